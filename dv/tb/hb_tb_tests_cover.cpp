// Directed runs for sequencer and scheduler paths that the other small-build tests leave out
#include <algorithm>
#include <cstdio>
#include <vector>

#include "hb_repair_model.h"
#include "hb_tb_apb.h"
#include "hb_tb_bits.h"
#include "hb_tb_flow.h"
#include "hb_tb_master.h"
#include "hb_tb_regs.h"
#include "hb_tb_sram.h"
#include "hb_tb_tests.h"

namespace {

constexpr int kind_write = 0;
constexpr int kind_read = 1;
constexpr int kind_rwc = 2;
constexpr int amode_all = 0;
constexpr int amode_wordline = 1;
constexpr int amode_neighbors = 2;
constexpr int lcount_rows = 14;
constexpr int lcount_wbg = 15;

// Program store and parameter writes go to the block and to the model together
bool write_program(hb_tb_env& env, hb_ref_model& model, int ustart, const std::vector<hb_element>& program) {
  bool refused = false;
  for (size_t k = 0; k < program.size(); k++) {
    uint64_t value = program[k].encode();
    uint32_t addr = hb_reg::prog + 8 * static_cast<uint32_t>(ustart + k);
    refused |= env.apb->write(addr, static_cast<uint32_t>(value));
    refused |= env.apb->write(addr + 4, static_cast<uint32_t>(value >> 32));
    model.prog_write(ustart + static_cast<int>(k), value);
  }
  return env.check(!refused, "a PROG write was refused while the engine was free");
}

bool write_param(hb_tb_env& env, hb_ref_model& model, int entry, uint32_t value) {
  bool refused = env.apb->write(hb_reg::param + 4 * entry, value);
  model.param_write(entry, value);
  return env.check(!refused, "PARAM[%d] write refused", entry);
}

hb_element element(int first_kind, int first_inv, int second_kind, int second_inv, int amode) {
  hb_element result;
  result.nops = 2;
  result.op_kind[0] = first_kind;
  result.op_inv[0] = first_inv;
  result.op_kind[1] = second_kind;
  result.op_inv[1] = second_inv;
  result.amode = amode;
  return result;
}

hb_run_cfg user_cfg(hb_tb_env& env, int ustart, uint32_t mem_en) {
  hb_run_cfg run_cfg = march_cfg(env, 0, mem_en);
  run_cfg.alg = HB_ALG_USER;
  run_cfg.ustart = ustart;
  run_cfg.group_en = groups_of(env, run_cfg.mem_en);
  return run_cfg;
}

// Expected results from the model with the program store written so far, started from the
// contents each memory had as its window opened
hb_run_result predict_user(hb_tb_env& env, const hb_ref_model& model, const hb_run_cfg& run_cfg) {
  std::vector<hb_mem_model> copies;
  copies.reserve(env.nmem);
  for (int i = 0; i < env.nmem; i++) {
    const hb_mem_model* snapshot = env.srams[i]->snapshot();
    if ((run_cfg.mem_en >> i & 1) && !snapshot)
      env.error("mem %d is in the run but its window never opened", i);
    copies.push_back(snapshot ? *snapshot : env.srams[i]->mem);
  }
  std::vector<hb_mem_model*> pointers;
  for (auto& copy : copies) pointers.push_back(&copy);
  hb_run_result result = model.run(run_cfg, pointers);
  if (result.unmodeled) env.error("the reference model cannot predict this run: %s", result.note.c_str());
  return result;
}

uint64_t test_accesses(hb_tb_env& env, int mem) {
  return env.srams[mem]->test_reads + env.srams[mem]->test_writes;
}

void stuck_cell(hb_tb_env& env, int mem, int row, int col, int value) {
  hb_fault fault;
  fault.kind = hb_fault_kind::stuck_at;
  fault.victim.row = row;
  fault.victim.col = col;
  fault.value = value;
  fault.label = "stuck cell";
  env.srams[mem]->mem.inject(fault);
}

// Smallest memories of the build, which keep the row-bounded loops short
std::vector<int> small_memories(hb_tb_env& env, int count) {
  std::vector<int> order;
  for (int i = 0; i < env.nmem; i++) order.push_back(i);
  std::stable_sort(order.begin(), order.end(),
                   [&](int a, int b) { return env.mems[a].depth < env.mems[b].depth; });
  order.resize(std::min<size_t>(order.size(), count));
  return order;
}

bool end_aborted(hb_tb_env& env, uint32_t mem_en, uint64_t limit, const char* label) {
  if (!wait_run_done(env, limit)) return false;
  uint32_t status = env.apb->read(hb_reg::status);
  uint32_t err = env.apb->read(hb_reg::err);
  uint32_t done = env.apb->read(hb_reg::mem_done);
  env.check((status & hb_reg::st_aborted) && !(status & hb_reg::st_pass) && !(status & hb_reg::st_busy),
            "%s: STATUS 0x%08x, DONE and ABORTED with PASS clear expected", label, status);
  env.check(err == 0, "%s: ERR 0x%03x after a plain abort, 0 expected", label, err);
  env.check(!(done & mem_en), "%s: MEM_DONE 0x%08x has memories of the aborted session 0x%08x", label, done,
            mem_en);
  return true;
}

}  // namespace

// Nested loops: an outer loop bounded by each memory's rows around an inner loop, on the
// four smallest memories with one stuck cell
HB_TB_TEST(cover_nested_loops) {
  env.watchdog_cycles = 20000000;
  if (!env.power_up(false)) return;
  hb_ref_model model(env.build, env.mems, env.nmem);
  const int count_entry = 9;
  if (!write_param(env, model, count_entry, 2)) return;

  // Every read expects what the program last wrote there, so only the fault fails
  std::vector<hb_element> program;
  program.push_back(element(kind_write, 0, kind_write, 0, amode_all));
  hb_element flip = element(kind_read, 0, kind_write, 1, amode_wordline);
  program.push_back(flip);
  hb_element inner = element(kind_write, 0, kind_read, 0, amode_wordline);
  inner.isel = 1;
  inner.loop = 1;
  inner.lvl = 1;
  inner.lstart = 2;
  program.push_back(inner);
  hb_element outer = element(kind_write, 0, kind_read, 0, amode_neighbors);
  outer.loop = 1;
  outer.lvl = 0;
  outer.lstart = 1;
  outer.lcount = lcount_rows;
  program.push_back(outer);
  hb_element last = element(kind_write, 0, kind_rwc, 0, amode_all);
  last.end = 1;
  program.push_back(last);

  std::vector<int> mems = small_memories(env, 4);
  uint32_t mask = 0;
  for (int mem : mems) mask |= 1u << mem;

  // A fixed inner count, then an inner loop bounded by each memory's word backgrounds
  struct variant {
    int ustart;
    int inner_count;
  };
  for (const variant& run : {variant{0, count_entry}, variant{40, lcount_wbg}}) {
    int ustart = run.ustart;
    std::vector<hb_element> placed = program;
    for (hb_element& item : placed) item.lstart += ustart;
    placed[2].lcount = run.inner_count;
    if (!write_program(env, model, ustart, placed)) return;
    clear_faults(env);
    stuck_cell(env, mems[1], 3, 0, 1);
    hb_run_cfg run_cfg = user_cfg(env, ustart, mask);
    char label[64];
    std::snprintf(label, sizeof label, "nested loops at USTART %d, inner LCOUNT %d", ustart, run.inner_count);
    if (!start_run(env, run_cfg, false)) {
      env.error("%s: CMD.START refused", label);
      return;
    }
    if (!wait_run_done(env, 4000000)) return;
    hb_run_result expected = predict_user(env, model, run_cfg);
    bool others_clean = true;
    for (int mem : mems)
      if (mem != mems[1]) others_clean &= !expected.mems[mem].fail;
    env.check(!expected.pass && expected.mems[mems[1]].fail && others_clean,
              "%s: the model should fail exactly the memory with the stuck cell", label);
    compare_results(env, expected, false, label);
  }
}

// CMD.ABORT while a retention pause counts, then the same program again from the start
HB_TB_TEST(cover_pause_abort) {
  env.watchdog_cycles = 20000000;
  if (!env.power_up(false)) return;
  hb_ref_model model(env.build, env.mems, env.nmem);
  const int pause_entry = 1;
  const uint32_t pause_cycles = 20000;
  if (!write_param(env, model, pause_entry, pause_cycles)) return;

  std::vector<hb_element> program;
  program.push_back(element(kind_write, 0, kind_write, 1, amode_all));
  hb_element hold = element(kind_read, 1, kind_write, 0, amode_all);
  hold.pause = pause_entry;
  program.push_back(hold);
  hb_element last = element(kind_read, 0, kind_read, 0, amode_all);
  last.end = 1;
  program.push_back(last);
  if (!write_program(env, model, 0, program)) return;

  int mem = small_memories(env, 1)[0];
  env.masters[mem]->traffic = false;
  clear_faults(env);
  hb_run_cfg run_cfg = user_cfg(env, 0, 1u << mem);
  uint64_t words = static_cast<uint64_t>(env.mems[mem].depth);
  uint64_t before = test_accesses(env, mem);
  uint64_t reads = env.srams[mem]->test_reads;
  if (!start_run(env, run_cfg, false)) {
    env.error("pause abort: CMD.START refused");
    return;
  }

  // Element 0 writes every word twice, and element 1 must not read before its pause ends
  if (!env.wait_for([&] { return test_accesses(env, mem) - before >= 2 * words; }, 200000)) {
    env.error("pause abort: mem %d did not get the %llu writes of element 0", mem,
              static_cast<unsigned long long>(2 * words));
    return;
  }
  uint64_t written = env.clk_cycles;
  env.run_cycles(2000);
  env.check(env.srams[mem]->test_reads == reads && (env.apb->read(hb_reg::status) & hb_reg::st_busy),
            "pause abort: mem %d was read, or the run ended, within the %u-cycle pause", mem, pause_cycles);
  if (env.apb->write(hb_reg::cmd, hb_reg::cmd_abort)) env.error("pause abort: CMD.ABORT refused");
  if (!end_aborted(env, 1u << mem, pause_cycles, "pause abort")) return;
  env.check(env.clk_cycles - written < pause_cycles,
            "pause abort: the run ended %llu cycles after element 0, so the abort waited out the pause",
            static_cast<unsigned long long>(env.clk_cycles - written));
  env.check(env.srams[mem]->test_reads == reads, "pause abort: mem %d was read after the abort", mem);

  // A later start runs the whole program, pause included
  stuck_cell(env, mem, 1, 0, 0);
  if (!start_run(env, run_cfg, false)) {
    env.error("pause abort: CMD.START after the abort refused");
    return;
  }
  if (!wait_run_done(env, 8 * pause_cycles + 200000)) return;
  compare_results(env, predict_user(env, model, run_cfg), false, "run after the pause abort");
}

// CMD.ABORT while the window waits for a grant, and while the first test image of a session
// with analysis is broadcast. Neither may reach the memory with a test access.
HB_TB_TEST(cover_early_aborts) {
  env.watchdog_cycles = 20000000;
  if (!env.power_up(true)) return;
  int mem = small_memories(env, 1)[0];
  clear_faults(env);

  // Grant held back far beyond the abort
  {
    const char* label = "abort before the grant";
    hb_tb_master& master = *env.masters[mem];
    int delay_min = master.grant_delay_min;
    int delay_max = master.grant_delay_max;
    master.grant_delay_min = 50000;
    master.grant_delay_max = 50000;
    hb_run_cfg run_cfg = march_cfg(env, 1u << env.mems[mem].group, 1u << mem);
    uint64_t before = test_accesses(env, mem);
    if (!start_run(env, run_cfg, false)) {
      env.error("%s: CMD.START refused", label);
      return;
    }
    bool requested = env.wait_for([&] { return get_bit(env.top->own_req, mem); }, 2000);
    env.check(requested, "%s: own_req[%d] did not rise", label, mem);
    env.run_cycles(300);
    env.check(!get_bit(env.top->own_gnt, mem), "%s: own_gnt[%d] rose before the abort", label, mem);
    if (env.apb->write(hb_reg::cmd, hb_reg::cmd_abort)) env.error("%s: CMD.ABORT refused", label);
    if (end_aborted(env, 1u << mem, 20000, label)) {
      env.check(!get_bit(env.top->own_req, mem), "%s: own_req[%d] still high after the run", label, mem);
      env.check(test_accesses(env, mem) == before, "%s: mem %d got %llu test accesses", label, mem,
                static_cast<unsigned long long>(test_accesses(env, mem) - before));
    }
    master.grant_delay_min = delay_min;
    master.grant_delay_max = delay_max;
    env.run_cycles(200);
    march_and_compare(env, run_cfg, false, false, "run after the abort before the grant");
  }

  // Abort as soon as the image starts to shift
  {
    const char* label = "abort in the image broadcast";
    hb_repair_table table(env.build, env.mems, env.nmem);
    for (int s = 0; s < table.spares(); s++)
      table.entry(mem, s) = hb_repair_entry::from_reg(env.apb->read(hb_reg::repair + 16 * mem + 4 * s));
    uint64_t table_bits = table.repair_bits(mem);
    hb_run_cfg run_cfg = march_cfg(env, 1u << env.mems[mem].group, 1u << mem);
    run_cfg.bira_en = true;
    run_cfg.repair_en = true;
    size_t mark = env.srams[mem]->update_values.size();
    uint64_t before = test_accesses(env, mem);
    bool requested = false;
    bool released = false;
    uint64_t at_release = 0;
    size_t hook = env.after_clk.size();
    env.after_clk.push_back([&] {
      bool req = get_bit(env.top->own_req, mem);
      if (requested && !req && !released) {
        at_release = env.srams[mem]->mem.repair_bits();
        released = true;
      }
      requested = req;
    });
    if (!start_run(env, run_cfg, false)) {
      env.error("%s: CMD.START refused", label);
      env.after_clk[hook] = [] {};
      return;
    }
    bool shifting = env.wait_for([&] { return env.top->rep_shift != 0; }, 20000);
    bool refused = env.apb->write(hb_reg::cmd, hb_reg::cmd_abort);
    bool in_time = env.srams[mem]->update_values.size() == mark;
    env.check(shifting && !refused && in_time,
              "%s: the abort must be accepted while the image shifts (shift seen %d, refused %d, "
              "updates before it %zu)",
              label, shifting, refused, env.srams[mem]->update_values.size() - mark);
    if (end_aborted(env, 1u << mem, 200000, label)) {
      hb_spare_test spare_test(env.mems[mem], env.build.spare_rows, env.build.spare_cols, table.entries(mem));
      const std::vector<uint64_t>& history = env.srams[mem]->update_values;
      uint64_t image_bits = 0;
      if (spare_test.has_image(1)) {
        hb_repair_table image(env.build, env.mems, env.nmem);
        image.set_entries(mem, spare_test.image(1));
        image_bits = image.repair_bits(mem);
      }
      env.check(spare_test.has_image(1) && history.size() == mark + 2 && history[mark] == image_bits &&
                    history[mark + 1] == table_bits,
                "%s: mem %d should get image 1 (0x%llx) and then its table (0x%llx), it got %zu updates",
                label, mem, static_cast<unsigned long long>(image_bits),
                static_cast<unsigned long long>(table_bits), history.size() - mark);
      env.check(released && at_release == table_bits, "%s: mem %d held 0x%llx when its request fell", label,
                mem, static_cast<unsigned long long>(at_release));
      env.check(test_accesses(env, mem) == before, "%s: mem %d got %llu test accesses", label, mem,
                static_cast<unsigned long long>(test_accesses(env, mem) - before));
      for (int s = 0; s < table.spares(); s++) {
        hb_repair_entry seen = hb_repair_entry::from_reg(env.apb->read(hb_reg::repair + 16 * mem + 4 * s));
        env.check(seen == table.entries(mem)[s], "%s: REPAIR[%d][%d] changed to 0x%05x", label, mem, s,
                  seen.reg());
      }
    }
    env.after_clk[hook] = [] {};
    run_cfg.bira_en = false;
    run_cfg.repair_en = false;
    march_and_compare(env, run_cfg, false, false, "run after the abort in the image broadcast");
  }
}
