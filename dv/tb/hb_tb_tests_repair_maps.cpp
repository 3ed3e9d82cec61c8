// Seeded fault maps through analysis, spare allocation, the repair chain and the fuses
#include <algorithm>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "hb_repair_model.h"
#include "hb_tb_apb.h"
#include "hb_tb_flow.h"
#include "hb_tb_fuse.h"
#include "hb_tb_master.h"
#include "hb_tb_regs.h"
#include "hb_tb_sram.h"
#include "hb_tb_tests.h"

namespace {

constexpr uint32_t fuse_busy_bit = 1u << 0;
constexpr uint32_t fuse_loaded_bit = 1u << 1;
constexpr uint32_t err_fuse = 1u << HB_ERR_FUSE;
constexpr uint32_t err_repair = 1u << HB_ERR_REPAIR;
constexpr uint32_t err_unrep = 1u << HB_ERR_UNREP;
constexpr uint32_t spare_window = 0xC00;

int fuse_used(uint32_t status) { return static_cast<int>((status >> 8) & 0xFF); }
int fuse_bad(uint32_t status) { return static_cast<int>((status >> 16) & 0xFF); }

hb_spare_set register_entries(const hb_tb_sram& sram, int spare_rows, int spare_cols) {
  hb_spare_set entries;
  for (int k = 0; k < spare_rows; k++) {
    hb_spare spare = sram.mem.spare_row(k);
    hb_repair_entry entry;
    entry.valid = spare.valid;
    entry.target = spare.valid ? spare.target : 0;
    entries.push_back(entry);
  }
  for (int k = 0; k < spare_cols; k++) {
    hb_spare spare = sram.mem.spare_col(k);
    hb_repair_entry entry;
    entry.valid = spare.valid;
    entry.target = spare.valid ? spare.target : 0;
    entries.push_back(entry);
  }
  return entries;
}

// The repair register of a memory holds no fused flag. We drop the flag on both sides and
// leave the rest of the compare to the model.
hb_spare_set without_fused(hb_spare_set entries) {
  for (hb_repair_entry& entry : entries) entry.fused = false;
  return entries;
}

bool same_mapping(const hb_spare_set& left, const hb_spare_set& right) {
  return hb_same_entries(without_fused(left), without_fused(right));
}

// Every repair register update of every memory. Once a spare holds a target it must keep
// it until the memory is powered down. The spare test's images add the free spares of one
// kind on their test targets for a while, and each is counted once per run until the
// memory's first new entry.
struct chain_watch {
  hb_tb_env& env;
  std::vector<uint64_t> updates;
  std::vector<hb_spare_set> held;
  std::vector<bool> grown;
  std::vector<int> images[2];
  int violations = 0;

  explicit chain_watch(hb_tb_env& env_ref) : env(env_ref) {
    env.after_clk.push_back([this] { sample(); });
    restart();
  }

  void restart() {
    updates.assign(env.nmem, 0);
    held.assign(env.nmem, hb_spare_set(env.build.spare_rows + env.build.spare_cols));
    for (int i = 0; i < env.nmem; i++) updates[i] = env.srams[i]->updates;
    start_run();
  }

  void start_run() {
    grown.assign(env.nmem, false);
    for (auto& count : images) count.assign(env.nmem, 0);
  }

  void sample() {
    for (int i = 0; i < env.nmem; i++) {
      if (env.srams[i]->updates == updates[i]) continue;
      updates[i] = env.srams[i]->updates;
      hb_spare_set now = register_entries(*env.srams[i], env.build.spare_rows, env.build.spare_cols);
      if (!grown[i]) {
        hb_spare_test test(env.mems[i], env.build.spare_rows, env.build.spare_cols, held[i]);
        bool image = false;
        for (int k = 1; k <= 2 && !image; k++)
          if (test.has_image(k) && same_mapping(now, test.image(k))) {
            images[k - 1][i]++;
            image = true;
          }
        if (image) continue;
      }
      for (size_t s = 0; s < now.size(); s++) {
        if (held[i][s].valid && (!now[s].valid || now[s].target != held[i][s].target)) {
          violations++;
          env.error("mem %d spare %zu held target %d and the chain changed it to %s", i, s,
                    held[i][s].target, now[s].valid ? std::to_string(now[s].target).c_str() : "unused");
        }
        if (!held[i][s].valid && now[s].valid) {
          held[i][s] = now[s];
          grown[i] = true;
        }
      }
    }
  }
};

struct pulse_watch {
  hb_tb_env& env;
  bool armed = false;
  std::vector<std::pair<int, int>> pulses;

  explicit pulse_watch(hb_tb_env& env_ref) : env(env_ref) {
    env.before_clk.push_back([this] {
      if (armed && env.top->fuse_pgm)
        pulses.push_back({static_cast<int>(env.top->fuse_addr), static_cast<int>(env.top->fuse_pgm_bit)});
    });
  }
};

struct totals {
  int maps = 0;
  int failing = 0;
  int repairable = 0;
  int hits = 0;
  int misses = 0;
  int rejected = 0;
  int failures = 0;
  int fused_maps = 0;
  int second_maps = 0;
  int second_misses = 0;
  int spare_fault_repairable = 0;
  int spare_fault_hits = 0;
  int recorded_maps = 0;
  int record_mismatches = 0;
};

class repair_maps {
 public:
  explicit repair_maps(hb_tb_env& env_ref)
      : env(env_ref),
        model(env_ref.build, env_ref.mems, env_ref.nmem),
        spare_rows(env_ref.build.spare_rows),
        spare_cols(env_ref.build.spare_cols),
        spares(env_ref.build.spare_rows + env_ref.build.spare_cols),
        chain(env_ref),
        fuse_pulses(env_ref) {
    for (int i = 0; i < env.nmem; i++) allocators.emplace_back(new hb_repair_alloc(model, i));
  }

  void run(int index, bool power_on, bool through_fuses);

  bool rerun = true;
  uint32_t groups = 0xFFFFFFFFu;

  hb_tb_env& env;
  hb_ref_model model;
  int spare_rows;
  int spare_cols;
  int spares;
  chain_watch chain;
  pulse_watch fuse_pulses;
  std::vector<std::unique_ptr<hb_repair_alloc>> allocators;
  totals sum;

 private:
  bool wait_fuse_idle(uint64_t max_cycles);
  std::vector<hb_spare_set> read_table();
  void check_spare_test(const std::vector<hb_spare_records>& records, const std::vector<hb_spare_set>& old,
                        const std::vector<hb_fault_map>& maps, const char* label, uint32_t members);
  void check_spare_rules(const hb_spare_records& records, const hb_spare_set& old, const hb_spare_set& table,
                         const hb_fault_map& map, const char* label);
  void fuse_round_trip(const std::vector<hb_spare_set>& table, const std::vector<hb_fault_map>& maps);
  void run_with_old_entries(const std::vector<hb_spare_set>& old, const std::vector<hb_fault_map>& maps);
};

bool repair_maps::wait_fuse_idle(uint64_t max_cycles) {
  uint64_t end = env.clk_cycles + max_cycles;
  while (env.clk_cycles < end) {
    if (!(env.apb->read(hb_reg::fuse_status) & fuse_busy_bit)) return true;
    env.run_cycles(200);
  }
  env.error("FUSE_STATUS.BUSY still set %llu cycles later", static_cast<unsigned long long>(max_cycles));
  return false;
}

std::vector<hb_spare_set> repair_maps::read_table() {
  std::vector<hb_spare_set> table(env.nmem);
  for (int i = 0; i < env.nmem; i++)
    for (int s = 0; s < spares; s++)
      table[i].push_back(hb_repair_entry::from_reg(env.apb->read(hb_reg::repair + 16 * i + 4 * s)));
  return table;
}

// SPARE registers against the model's spare test, and one image of each kind per memory
// with free spares of that kind
void repair_maps::check_spare_test(const std::vector<hb_spare_records>& records,
                                   const std::vector<hb_spare_set>& old, const std::vector<hb_fault_map>& maps,
                                   const char* label, uint32_t members) {
  for (int i = 0; i < env.nmem; i++) {
    bool member = members >> i & 1;
    hb_spare_records seen;
    for (int s = 0; s < spares; s++)
      seen.push_back(hb_spare_record::from_reg(env.apb->read(spare_window + 16 * i + 4 * s)));
    bool any = false;
    for (const hb_spare_record& record : records[i]) any = any || !record.clean();
    sum.recorded_maps += member && any;
    if (seen != records[i]) {
      sum.record_mismatches++;
      env.error("map %s %s: SPARE shows %s, the model's spare test gives %s", maps[i].name.c_str(), label,
                hb_record_text(seen, spare_rows).c_str(), hb_record_text(records[i], spare_rows).c_str());
    }
    hb_spare_test test(env.mems[i], spare_rows, spare_cols, old[i]);
    for (int k = 1; k <= 2; k++) {
      int expected = member && test.has_image(k) ? 1 : 0;
      env.check(chain.images[k - 1][i] == expected, "map %s %s: image %d reached the memory %d times, %d expected",
                maps[i].name.c_str(), label, k, chain.images[k - 1][i], expected);
    }
  }
}

// What the spare rules leave visible at the end of a run, whatever the passes were: no new
// entry on a spare with MORE, a spare column on every recorded bit of a new spare row, and
// on every recorded row of a new spare column a winning spare row that was free at the
// spare test
void repair_maps::check_spare_rules(const hb_spare_records& records, const hb_spare_set& old,
                                    const hb_spare_set& table, const hb_fault_map& map, const char* label) {
  for (int s = 0; s < spares; s++) {
    if (!table[s].valid || old[s].valid) continue;
    const hb_spare_record& record = records[s];
    bool row = s < spare_rows;
    std::string spare = (row ? "R" : "C") + std::to_string(row ? s : s - spare_rows);
    if (record.more) {
      env.error("map %s %s: %s has MORE in its record but got target %d", map.name.c_str(), label, spare.c_str(),
                table[s].target);
      continue;
    }
    for (int k = 0; k < record.count; k++) {
      int position = record.pos[k];
      bool hidden = hb_position_hidden(table, spare_rows, records, s, position);
      env.check(hidden, "map %s %s: %s on %d leaves its recorded %s %d visible, table %s", map.name.c_str(), label,
                spare.c_str(), table[s].target, row ? "bit" : "row", position,
                hb_spare_text(table, spare_rows).c_str());
    }
  }
}

void repair_maps::run(int index, bool power_on, bool through_fuses) {
  int errors_before = env.errors;

  // A new die: blank fuses, fresh faults
  clear_faults(env);
  std::fill(env.fuse->array.begin(), env.fuse->array.end(), 0);
  uint32_t run_groups = groups & hb_reg::mem_mask(env.build.ngrp);
  uint32_t members = 0;
  std::vector<hb_fault_map> maps;
  for (int i = 0; i < env.nmem; i++) {
    std::string name = env.seed_name + ".r" + std::to_string(index) + ".m" + std::to_string(i);
    maps.push_back(hb_repair_map(env.mems[i], spare_rows, spare_cols, name));
    if (!(run_groups >> env.mems[i].group & 1)) continue;
    members |= 1u << i;
    for (const hb_fault& fault : maps.back().faults) env.srams[i]->mem.inject(fault);
  }

  // Blank fuses loaded, by the power-on sequence or by REPAIR_APPLY. Powering the memories
  // down clears their repair registers, so the chain watch starts over first.
  chain.restart();
  if (!env.power_up(power_on)) return;
  if (!power_on) {
    if (env.apb->write(hb_reg::cmd, hb_reg::cmd_repair_apply))
      env.error("run %d: CMD.REPAIR_APPLY refused after power-up", index);
  }
  if (!wait_fuse_idle(20000)) return;
  uint32_t fuse_status = env.apb->read(hb_reg::fuse_status);
  env.check((fuse_status & fuse_loaded_bit) && fuse_used(fuse_status) == 0 && fuse_bad(fuse_status) == 0,
            "run %d: FUSE_STATUS 0x%08x after loading blank fuses, LOADED with USED and BAD 0 expected",
            index, fuse_status);

  // The model's verdict on every map, with the spare test from the memories' own contents
  std::vector<hb_alloc_result> verdicts;
  std::vector<hb_spare_records> records;
  for (int i = 0; i < env.nmem; i++) {
    records.push_back(allocators[i]->spare_test(env.srams[i]->mem, hb_spare_set(spares), true));
    verdicts.push_back(allocators[i]->solve(env.srams[i]->mem, hb_spare_set(spares), records.back()));
  }

  // START clears every record, and only the session's memories get new ones
  for (int i = 0; i < env.nmem; i++)
    if (!(members >> i & 1)) records[i] = hb_spare_records(spares);
  chain.start_run();

  hb_run_cfg run_cfg = march_cfg(env, run_groups, members);
  run_cfg.bira_en = true;
  run_cfg.repair_en = true;
  if (!start_run(env, run_cfg, false)) {
    env.error("run %d: CMD.START with BIRA_EN and REPAIR_EN refused", index);
    return;
  }
  uint64_t bound = run_cycle_bound(env, run_cfg) * (spares + 4) + 200000;
  if (!wait_run_done(env, bound)) return;

  uint32_t status = env.apb->read(hb_reg::status);
  uint32_t err = env.apb->read(hb_reg::err);
  uint32_t mem_done = env.apb->read(hb_reg::mem_done);
  uint32_t mem_fail = env.apb->read(hb_reg::mem_fail);
  uint32_t mem_unrep = env.apb->read(hb_reg::mem_unrep);
  uint32_t mem_repaired = env.apb->read(hb_reg::mem_repaired);
  std::vector<hb_spare_set> table = read_table();
  check_spare_test(records, std::vector<hb_spare_set>(env.nmem, hb_spare_set(spares)), maps, "first run",
                   members);

  env.check(mem_done == members, "run %d: MEM_DONE 0x%08x, 0x%08x expected", index, mem_done, members);
  env.check(!(err & ~err_unrep), "run %d: ERR 0x%03x, only UNREP may be set", index, err);
  env.check(!!(err & err_unrep) == (mem_unrep != 0), "run %d: ERR.UNREP %d with MEM_UNREP 0x%08x",
            index, !!(err & err_unrep), mem_unrep);
  env.check(!(mem_unrep & mem_repaired), "run %d: MEM_UNREP 0x%08x and MEM_REPAIRED 0x%08x overlap",
            index, mem_unrep, mem_repaired);

  int hits = 0;
  int repairable = 0;
  int failing = 0;
  bool all_good = true;
  for (int i = 0; i < env.nmem; i++) {
    const hb_alloc_result& verdict = verdicts[i];
    const hb_fault_map& map = maps[i];
    bool fail = mem_fail >> i & 1;
    bool unrep = mem_unrep >> i & 1;
    bool repaired = mem_repaired >> i & 1;
    hb_spare_set held = register_entries(*env.srams[i], spare_rows, spare_cols);
    std::string reported = hb_spare_text(table[i], spare_rows);
    int before = env.errors;

    // A memory outside the run keeps its blank entries and reports nothing
    if (!(members >> i & 1)) {
      env.check(!fail && !unrep && !repaired && same_mapping(table[i], hb_spare_set(spares)) &&
                    same_mapping(held, hb_spare_set(spares)),
                "mem %d outside the run: MEM_FAIL %d MEM_UNREP %d MEM_REPAIRED %d, REPAIR shows %s, "
                "repair register %s", i, fail, unrep, repaired, reported.c_str(),
                hb_spare_text(held, spare_rows).c_str());
      continue;
    }
    sum.maps++;
    check_spare_rules(records[i], hb_spare_set(spares), table[i], map, "first run");

    env.check(fail == verdict.failing, "map %s (%s): MEM_FAIL %d, model says %d", map.name.c_str(),
              map.recipe.c_str(), fail, verdict.failing);
    if (verdict.failing) {
      failing++;
      env.check(unrep != repaired, "map %s (%s): a failing memory must be repaired or unrepairable, "
                "MEM_REPAIRED %d MEM_UNREP %d", map.name.c_str(), map.recipe.c_str(), repaired, unrep);
    } else {
      env.check(!unrep && !repaired, "map %s: clean memory reported repaired %d, unrepairable %d",
                map.name.c_str(), repaired, unrep);
    }
    for (int s = 0; s < spares; s++) {
      const hb_repair_entry& entry = table[i][s];
      if (!entry.valid) continue;
      bool row = s < spare_rows;
      int limit = row ? 1 << env.mems[i].raw : env.mems[i].width;
      env.check(entry.target < limit && !entry.fused,
                "map %s: REPAIR[%d][%d] = %s %d%s, a soft entry below %d expected", map.name.c_str(), i,
                s, row ? "row" : "bit", entry.target, entry.fused ? " fused" : "", limit);
    }
    env.check(same_mapping(table[i], held),
              "map %s: REPAIR shows %s but the memory's repair register holds %s", map.name.c_str(),
              reported.c_str(), hb_spare_text(held, spare_rows).c_str());
    if (repaired) {
      hb_repair_check retest = allocators[i]->check(env.srams[i]->mem, table[i]);
      env.check(retest.pass, "map %s (%s): reported repaired with %s, which leaves %u fails in %zu cells",
                map.name.c_str(), map.recipe.c_str(), reported.c_str(), retest.count,
                retest.cells.size());
      if (!verdict.repairable && retest.pass)
        env.error("map %s (%s): the model finds no repair but the block's %s passes", map.name.c_str(),
                  map.recipe.c_str(), reported.c_str());
    }

    bool spare_fault = map.recipe.find("spare") != std::string::npos;
    if (verdict.repairable && verdict.failing) {
      repairable++;
      sum.spare_fault_repairable += spare_fault;
      if (repaired && env.errors == before) {
        hits++;
        sum.spare_fault_hits += spare_fault;
      } else if (!repaired) {
        sum.misses++;
        env.info("miss: map %s (%s, %zu faults, %zu fail cells) not reported repaired, REPAIR shows %s, the "
                 "model repairs it with %s, records %s", map.name.c_str(), map.recipe.c_str(), map.faults.size(),
                 verdict.first_cells.size(), reported.c_str(),
                 hb_spare_text(verdict.entries, spare_rows).c_str(),
                 hb_record_text(records[i], spare_rows).c_str());
      }
    } else if (verdict.failing && unrep) {
      sum.rejected++;
    }
    if (env.errors != before) {
      sum.failures++;
      all_good = false;
    }
  }
  uint32_t pass_expected = mem_unrep == 0 && err == 0 && (mem_fail & ~mem_repaired) == 0;
  env.check(!!(status & hb_reg::st_pass) == !!pass_expected && (status & hb_reg::st_done) &&
                !(status & hb_reg::st_aborted),
            "run %d: STATUS 0x%08x, PASS %u expected", index, status, pass_expected);
  sum.failing += failing;
  sum.repairable += repairable;
  sum.hits += hits;
  env.info("run %d: %d maps, %d failing, %d repairable, %d repaired, %d reported unrepairable",
           index, __builtin_popcount(members), failing, repairable, __builtin_popcount(mem_repaired),
           __builtin_popcount(mem_unrep));

  if (through_fuses && all_good && env.errors == errors_before) fuse_round_trip(table, maps);
}

// FUSE_APPEND of the run's soft entries, then a reset of the BIST domain whose power-on
// sequence loads them back
void repair_maps::fuse_round_trip(const std::vector<hb_spare_set>& table,
                                  const std::vector<hb_fault_map>& maps) {
  hb_repair_table expected(env.build, env.mems, env.nmem);
  for (int i = 0; i < env.nmem; i++) expected.set_entries(i, table[i]);
  int used = fuse_used(env.apb->read(hb_reg::fuse_status));
  hb_fuse_append plan = expected.plan_append(used);
  std::vector<uint32_t> image = hb_repair_table::append_image(env.fuse->array, plan);

  fuse_pulses.pulses.clear();
  fuse_pulses.armed = true;
  if (env.apb->write(hb_reg::cmd, hb_reg::cmd_fuse_append)) {
    env.error("CMD.FUSE_APPEND refused after the run");
    return;
  }
  bool idle = wait_fuse_idle(plan.pulses.size() * (env.fuse->busy_max + 300) + 20000);
  fuse_pulses.armed = false;
  if (!idle) return;

  bool order = fuse_pulses.pulses.size() == plan.pulses.size();
  size_t first_wrong = 0;
  for (size_t k = 0; order && k < plan.pulses.size(); k++) {
    first_wrong = k;
    order = fuse_pulses.pulses[k].first == plan.pulses[k].word &&
            fuse_pulses.pulses[k].second == plan.pulses[k].bit;
  }
  env.check(order, "FUSE_APPEND gave %zu program pulses, %zu expected, first difference at pulse %zu",
            fuse_pulses.pulses.size(), plan.pulses.size(), first_wrong);
  env.check(env.fuse->array == image, "fuse array after FUSE_APPEND differs from the %zu records expected",
            plan.records.size());
  env.check(env.fuse->ignored_programs == 0, "%llu program pulses arrived while the macro was busy",
            static_cast<unsigned long long>(env.fuse->ignored_programs));
  uint32_t err = env.apb->read(hb_reg::err);
  env.check(!(err & err_fuse) == !plan.err, "ERR 0x%03x after FUSE_APPEND, ERR.FUSE %d expected", err,
            plan.err);
  uint32_t status = env.apb->read(hb_reg::fuse_status);
  env.check(fuse_used(status) == plan.used_after, "FUSE_STATUS.USED %d after FUSE_APPEND, %d expected",
            fuse_used(status), plan.used_after);
  expected.apply_append(plan);
  std::vector<hb_spare_set> after_append = read_table();
  for (int i = 0; i < env.nmem; i++)
    env.check(after_append[i] == expected.entries(i), "mem %d after FUSE_APPEND: REPAIR shows %s, %s expected",
              i, hb_spare_text(after_append[i], spare_rows).c_str(),
              hb_spare_text(expected.entries(i), spare_rows).c_str());

  // Reset of the BIST domain alone, so the memories keep their repair registers
  hb_run_cfg por_cfg = march_cfg(env, hb_reg::mem_mask(env.build.ngrp), hb_reg::mem_mask(env.nmem));
  arm_snapshots(env);
  env.set_rst_n(false);
  env.run_cycles(6);
  env.top->por_en = 1;
  env.top->por_repair_en = 0;
  env.por_en = true;
  env.set_rst_n(true);
  if (!env.wait_ready(env.por_cycle_bound())) {
    env.error("ready did not rise after the reset that reloads the fuses");
    return;
  }

  hb_repair_table reloaded(env.build, env.mems, env.nmem);
  hb_fuse_load load = reloaded.load(env.fuse->array);
  status = env.apb->read(hb_reg::fuse_status);
  env.check((status & fuse_loaded_bit) && fuse_used(status) == load.used && fuse_bad(status) == load.bad &&
                load.used == plan.used_after && load.bad == 0,
            "FUSE_STATUS 0x%08x after the reload, LOADED with USED %d and BAD %d expected", status,
            load.used, load.bad);
  std::vector<hb_spare_set> loaded = read_table();
  int fused = 0;
  for (int i = 0; i < env.nmem; i++) {
    hb_spare_set held = register_entries(*env.srams[i], spare_rows, spare_cols);
    bool same = loaded[i] == expected.entries(i) && loaded[i] == reloaded.entries(i);
    env.check(same, "map %s after the reload: REPAIR shows %s, the fused entries are %s",
              maps[i].name.c_str(), hb_spare_text(loaded[i], spare_rows).c_str(),
              hb_spare_text(expected.entries(i), spare_rows).c_str());
    env.check(same_mapping(loaded[i], held), "mem %d after the reload: repair register holds %s", i,
              hb_spare_text(held, spare_rows).c_str());
    if (same) fused++;
  }
  sum.fused_maps += fused;

  // The power-on self-test now runs with the fused repairs
  hb_run_result expected_por = predict_run(env, por_cfg);
  uint32_t mem_fail = env.apb->read(hb_reg::mem_fail);
  env.check(mem_fail == (expected_por.mem_fail & hb_reg::mem_mask(env.nmem)),
            "power-on MEM_FAIL 0x%08x with the fused repairs, model says 0x%08x", mem_fail,
            expected_por.mem_fail & hb_reg::mem_mask(env.nmem));
  if (rerun) run_with_old_entries(loaded, maps);
}

// A second run on the same die, where every entry is old and fused
void repair_maps::run_with_old_entries(const std::vector<hb_spare_set>& old,
                                       const std::vector<hb_fault_map>& maps) {
  std::vector<hb_alloc_result> verdicts;
  std::vector<hb_spare_records> records;
  for (int i = 0; i < env.nmem; i++) {
    records.push_back(allocators[i]->spare_test(env.srams[i]->mem, old[i], true));
    verdicts.push_back(allocators[i]->solve(env.srams[i]->mem, old[i], records.back()));
  }
  chain.restart();
  for (int i = 0; i < env.nmem; i++) chain.held[i] = old[i];

  hb_run_cfg run_cfg = march_cfg(env, hb_reg::mem_mask(env.build.ngrp), hb_reg::mem_mask(env.nmem));
  run_cfg.bira_en = true;
  run_cfg.repair_en = true;
  if (!start_run(env, run_cfg, false)) {
    env.error("second run: CMD.START refused");
    return;
  }
  if (!wait_run_done(env, run_cycle_bound(env, run_cfg) * (spares + 4) + 200000)) return;
  uint32_t err = env.apb->read(hb_reg::err);
  uint32_t mem_fail = env.apb->read(hb_reg::mem_fail);
  uint32_t mem_unrep = env.apb->read(hb_reg::mem_unrep);
  uint32_t mem_repaired = env.apb->read(hb_reg::mem_repaired);
  std::vector<hb_spare_set> table = read_table();
  check_spare_test(records, old, maps, "second run", hb_reg::mem_mask(env.nmem));
  env.check(!(err & ~err_unrep) && !!(err & err_unrep) == (mem_unrep != 0),
            "second run: ERR 0x%03x with MEM_UNREP 0x%08x", err, mem_unrep);

  for (int i = 0; i < env.nmem; i++) {
    const hb_alloc_result& verdict = verdicts[i];
    const hb_fault_map& map = maps[i];
    bool fail = mem_fail >> i & 1;
    bool unrep = mem_unrep >> i & 1;
    bool repaired = mem_repaired >> i & 1;
    sum.second_maps++;
    check_spare_rules(records[i], old[i], table[i], map, "second run");
    env.check(fail == verdict.failing, "map %s second run: MEM_FAIL %d, model says %d",
              map.name.c_str(), fail, verdict.failing);
    env.check(verdict.failing ? unrep != repaired : !unrep && !repaired,
              "map %s second run: MEM_REPAIRED %d MEM_UNREP %d with MEM_FAIL %d", map.name.c_str(),
              repaired, unrep, fail);
    for (int s = 0; s < spares; s++) {
      if (old[i][s].valid)
        env.check(table[i][s] == old[i][s],
                  "map %s second run: old entry %d changed from 0x%05x to 0x%05x", map.name.c_str(),
                  s, old[i][s].reg(), table[i][s].reg());
      else if (table[i][s].valid)
        env.check(!table[i][s].fused, "map %s second run: new entry %d is already fused",
                  map.name.c_str(), s);
    }
    env.check(same_mapping(table[i], register_entries(*env.srams[i], spare_rows, spare_cols)),
              "map %s second run: REPAIR and the repair register differ", map.name.c_str());
    if (repaired) {
      hb_repair_check retest = allocators[i]->check(env.srams[i]->mem, table[i]);
      env.check(retest.pass, "map %s second run: reported repaired with %s, which leaves %u fails",
                map.name.c_str(), hb_spare_text(table[i], spare_rows).c_str(), retest.count);
    }
    if (verdict.failing && verdict.repairable && !repaired) {
      sum.second_misses++;
      env.info("second run miss: map %s (%s) with old entries %s, the model repairs it with %s",
               map.name.c_str(), map.recipe.c_str(), hb_spare_text(old[i], spare_rows).c_str(),
               hb_spare_text(verdict.entries, spare_rows).c_str());
    }
  }
}

}  // namespace

HB_TB_TEST(repair_maps) {
  env.watchdog_cycles = 2000000000ull;
  int shards = static_cast<int>(env.plusarg_int("shards", 1));
  int shard = static_cast<int>(env.plusarg_int("shard", 0));
  int runs = static_cast<int>(env.plusarg_int("runs", 1));
  int first = static_cast<int>(env.plusarg_int("first", 0));
  bool power_on = env.plusarg_int("por", 1) != 0;
  bool through_fuses = env.plusarg_int("fuses", 1) != 0;
  env.fuse->busy_min = static_cast<int>(env.plusarg_int("fuse_busy_min", 16));
  env.fuse->busy_max = static_cast<int>(env.plusarg_int("fuse_busy_max", 40));
  for (auto& master : env.masters) master->access_percent = 10;

  repair_maps test(env);
  test.rerun = env.plusarg_int("rerun", 1) != 0;
  test.groups = static_cast<uint32_t>(env.plusarg_int("groups", test.groups));
  for (int run = first + shard; run < runs; run += shards) test.run(run, power_on, through_fuses);

  const totals& sum = test.sum;
  double percent = sum.repairable ? 100.0 * sum.hits / sum.repairable : 0.0;
  std::printf("INFO  %d maps, %d failing, %d repairable by the model, %d misses, %d correctly "
              "unrepairable, %d with a failure, %d through the fuses\n",
              sum.maps, sum.failing, sum.repairable, sum.misses, sum.rejected, sum.failures,
              sum.fused_maps);
  std::printf("INFO  maps with faults in spares: %d of %d repairable maps repaired; without: %d of %d\n",
              sum.spare_fault_hits, sum.spare_fault_repairable, sum.hits - sum.spare_fault_hits,
              sum.repairable - sum.spare_fault_repairable);
  std::printf("INFO  spare test: %d maps with recorded spare fails, %d memories whose SPARE registers differ from "
              "the model\n", sum.recorded_maps, sum.record_mismatches);
  if (sum.second_maps)
    std::printf("INFO  second runs with the fused entries: %d maps, %d misses\n", sum.second_maps,
                sum.second_misses);
  std::printf("INFO  repair target: %d of %d repairable maps repaired (%.1f%%)\n", sum.hits,
              sum.repairable, percent);
  if (sum.repairable == 0) env.error("no repairable map ran, so the figure means nothing");
  if (percent < 99.0) env.error("repair target missed: %.1f%% is below 99%%", percent);
}
