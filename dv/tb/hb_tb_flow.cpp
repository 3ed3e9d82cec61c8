// Run helpers: programming, waiting, model prediction and comparison
#include "hb_tb_flow.h"

#include "hb_tb_apb.h"
#include "hb_tb_master.h"
#include "hb_tb_regs.h"
#include "hb_tb_sram.h"
#include "hb_tb_tap.h"

uint32_t reg_read(hb_tb_env& env, bool via_tap, uint32_t addr, bool* error) {
  return via_tap ? env.tap->read(addr, error) : env.apb->read(addr, error);
}

bool reg_write(hb_tb_env& env, bool via_tap, uint32_t addr, uint32_t data) {
  return via_tap ? env.tap->write(addr, data) : env.apb->write(addr, data);
}

hb_run_cfg march_cfg(hb_tb_env& env, uint32_t group_en, uint32_t mem_en) {
  hb_run_cfg run_cfg;
  run_cfg.alg = HB_ALG_MARCHCM;
  run_cfg.group_en = group_en & hb_reg::mem_mask(env.build.ngrp);
  run_cfg.mem_en = mem_en & hb_reg::mem_mask(env.nmem);
  run_cfg.budget = 0xFFFF;
  return run_cfg;
}

uint32_t groups_of(hb_tb_env& env, uint32_t mem_mask) {
  uint32_t groups = 0;
  for (int i = 0; i < env.nmem; i++)
    if (mem_mask >> i & 1) groups |= 1u << env.mems[i].group;
  return groups;
}

void arm_snapshots(hb_tb_env& env) {
  for (auto& sram : env.srams) sram->arm_snapshot();
}

namespace {

hb_run_result predict_from(hb_tb_env& env, const hb_run_cfg& run_cfg,
                           std::vector<hb_mem_model>& copies,
                           const std::vector<uint64_t>& program = {}) {
  hb_ref_model model(env.build, env.mems, env.nmem);
  for (size_t k = 0; k < program.size(); k++) model.prog_write(static_cast<int>(k), program[k]);
  std::vector<hb_mem_model*> pointers;
  for (auto& copy : copies) pointers.push_back(&copy);
  hb_run_result result = model.run(run_cfg, pointers);
  if (result.unmodeled)
    env.error("the reference model cannot predict this run: %s", result.note.c_str());
  return result;
}

}  // namespace

hb_run_result predict_run(hb_tb_env& env, const hb_run_cfg& run_cfg,
                          const std::vector<uint64_t>& program) {
  std::vector<hb_mem_model> copies;
  copies.reserve(env.nmem);
  std::vector<int> missing;
  for (int i = 0; i < env.nmem; i++) {
    const hb_mem_model* snapshot = env.srams[i]->snapshot();
    if (!snapshot) missing.push_back(i);
    copies.push_back(snapshot ? *snapshot : env.srams[i]->mem);
  }
  hb_run_result result = predict_from(env, run_cfg, copies, program);
  for (int i : missing)
    if (result.mems[i].tested)
      env.error("mem %d is tested by the run but its window never opened, so its start "
                "contents are unknown", i);
  return result;
}

hb_run_result predict_now(hb_tb_env& env, const hb_run_cfg& run_cfg) {
  std::vector<hb_mem_model> copies;
  copies.reserve(env.nmem);
  for (auto& sram : env.srams) copies.push_back(sram->mem);
  return predict_from(env, run_cfg, copies);
}

uint64_t run_cycle_bound(hb_tb_env& env, const hb_run_cfg& run_cfg) {
  hb_ref_model model(env.build, env.mems, env.nmem);
  uint32_t skip = 0;
  uint64_t total = 2000;

  // A session with analysis first runs its program once per spare kind under a test image
  // and then broadcasts the table, so three broadcasts at most
  uint64_t chain = 0;
  for (int i = 0; i < env.nmem; i++)
    chain += env.build.spare_rows * (1 + env.mems[i].raw) +
             env.build.spare_cols * (1 + env.mems[i].bw);
  uint64_t images = run_cfg.bira_en ? (env.build.spare_cols > 0 ? 2 : 1) : 0;
  uint64_t image_broadcasts = images > 0 ? (images + 1) * (2 * chain + 16) : 0;
  for (const auto& session : model.sessions(run_cfg, skip)) {
    hb_bounds bounds = model.bounds(session);
    uint64_t longest = 0;
    for (int mem : session) {
      uint64_t slots = 0;
      for (uint64_t step : model.element_slots(mem, run_cfg.alg, run_cfg.ustart, bounds))
        slots += step;
      if (slots > longest) longest = slots;
    }
    total += (1 + images) * (longest * 5 / 4 + 400) + image_broadcasts;
  }
  return total;
}

bool start_run(hb_tb_env& env, const hb_run_cfg& run_cfg, bool via_tap) {
  uint32_t cfg_value = (run_cfg.alg & 0x1F) | ((run_cfg.ustart & 0x3F) << 8) |
                       (run_cfg.log_en ? 1u << 16 : 0) | (run_cfg.bira_en ? 1u << 17 : 0) |
                       (run_cfg.repair_en ? 1u << 18 : 0);
  arm_snapshots(env);
  bool refused = false;
  refused |= reg_write(env, via_tap, hb_reg::err, 0x7FF);
  refused |= reg_write(env, via_tap, hb_reg::run_cfg, cfg_value);
  refused |= reg_write(env, via_tap, hb_reg::group_en, run_cfg.group_en);
  refused |= reg_write(env, via_tap, hb_reg::mem_en, run_cfg.mem_en);
  refused |= reg_write(env, via_tap, hb_reg::budget, run_cfg.budget);
  refused |= reg_write(env, via_tap, hb_reg::irq_en, 1);
  if (refused) env.error("run registers were refused while the engine was free");
  bool start_refused = reg_write(env, via_tap, hb_reg::cmd, hb_reg::cmd_start);
  return !start_refused;
}

bool wait_run_done(hb_tb_env& env, uint64_t max_cycles, bool via_tap) {
  bool done = env.wait_for([&] { return env.top->irq != 0; }, max_cycles);
  if (!done) {
    env.error("irq did not rise within %llu cycles of the start",
              static_cast<unsigned long long>(max_cycles));
    return false;
  }
  uint32_t status = reg_read(env, via_tap, hb_reg::status);
  return env.check(status & hb_reg::st_done, "irq is high but STATUS 0x%08x has DONE clear",
                   status);
}

int compare_results(hb_tb_env& env, const hb_run_result& expected, bool via_tap,
                    const char* label) {
  int before = env.errors;
  const char* port = via_tap ? "TAP" : "APB";
  uint32_t all = hb_reg::mem_mask(env.nmem);
  uint32_t status = reg_read(env, via_tap, hb_reg::status);
  env.check((status & hb_reg::st_done) && !(status & hb_reg::st_busy),
            "%s: STATUS 0x%08x through %s, DONE set and BUSY clear expected", label, status, port);
  env.check(!!(status & hb_reg::st_pass) == expected.pass,
            "%s: STATUS.PASS %d through %s, model says %d", label, !!(status & hb_reg::st_pass),
            port, expected.pass);
  env.check(!(status & hb_reg::st_aborted), "%s: STATUS.ABORTED set", label);
  uint32_t err = reg_read(env, via_tap, hb_reg::err);
  env.check(err == expected.err, "%s: ERR 0x%03x through %s, model says 0x%03x", label, err, port,
            expected.err);
  uint32_t done = reg_read(env, via_tap, hb_reg::mem_done);
  uint32_t fail = reg_read(env, via_tap, hb_reg::mem_fail);
  uint32_t skip = reg_read(env, via_tap, hb_reg::mem_skip);
  env.check(done == (expected.mem_done & all), "%s: MEM_DONE 0x%08x through %s, model says 0x%08x",
            label, done, port, expected.mem_done & all);
  env.check(fail == (expected.mem_fail & all), "%s: MEM_FAIL 0x%08x through %s, model says 0x%08x",
            label, fail, port, expected.mem_fail & all);
  env.check(skip == (expected.mem_skip & all), "%s: MEM_SKIP 0x%08x through %s, model says 0x%08x",
            label, skip, port, expected.mem_skip & all);
  for (int i = 0; i < env.nmem; i++) {
    const hb_mem_result& mem = expected.mems[i];
    uint32_t stat = reg_read(env, via_tap, hb_reg::mem_stat + 4 * i);
    uint32_t count = mem.count > HB_FAIL_COUNT_MAX ? HB_FAIL_COUNT_MAX : mem.count;
    env.check((stat & 0xFFFF) == count, "%s: mem %d MEM_STAT.COUNT %u through %s, model says %u",
              label, i, stat & 0xFFFF, port, count);
    env.check(((stat >> hb_reg::ms_fail) & 1) == mem.fail,
              "%s: mem %d MEM_STAT.FAIL %u, model says %d", label, i, (stat >> hb_reg::ms_fail) & 1,
              mem.fail);
    env.check(((stat >> hb_reg::ms_done) & 1) == mem.done,
              "%s: mem %d MEM_STAT.DONE %u, model says %d", label, i, (stat >> hb_reg::ms_done) & 1,
              mem.done);
    env.check(((stat >> hb_reg::ms_skip) & 1) == mem.skip,
              "%s: mem %d MEM_STAT.SKIP %u, model says %d", label, i, (stat >> hb_reg::ms_skip) & 1,
              mem.skip);
  }
  return env.errors - before;
}

int march_and_compare(hb_tb_env& env, const hb_run_cfg& run_cfg, bool start_via_tap,
                      bool read_via_tap, const char* label) {
  int before = env.errors;
  if (!start_run(env, run_cfg, start_via_tap)) {
    env.error("%s: CMD.START was refused", label);
    return env.errors - before;
  }
  if (wait_run_done(env, run_cycle_bound(env, run_cfg), read_via_tap))
    compare_results(env, predict_run(env, run_cfg), read_via_tap, label);
  return env.errors - before;
}

std::vector<hb_port_counts> port_counts(hb_tb_env& env) {
  std::vector<hb_port_counts> counts;
  for (auto& sram : env.srams)
    counts.push_back({sram->test_reads, sram->test_writes, sram->test_dual});
  return counts;
}

std::vector<hb_port_counts> expected_port_counts(hb_tb_env& env, const hb_run_cfg& run_cfg) {
  hb_ref_model model(env.build, env.mems, env.nmem);
  std::vector<hb_port_counts> counts(env.nmem);
  uint32_t skip = 0;
  for (const auto& session : model.sessions(run_cfg, skip)) {
    hb_bounds bounds = model.bounds(session);
    for (int mem : session) {
      hb_port_counts& count = counts[mem];
      model.for_each_op(mem, run_cfg.alg, run_cfg.ustart, bounds, [&](const hb_op& op) {
        switch (op.kind) {
          case hb_op_kind::write:
            count.writes++;
            break;
          case hb_op_kind::read:
            count.reads++;
            break;
          case hb_op_kind::rwc:
            count.reads++;
            count.writes++;
            break;
          case hb_op_kind::pair:
            if (op.partner) {
              count.reads++;
              count.writes++;
              count.dual++;
            } else if (op.form == 0) {
              count.reads++;
            } else {
              count.writes++;
            }
            break;
        }
      });
    }
  }
  return counts;
}

int check_port_counts(hb_tb_env& env, const hb_run_cfg& run_cfg,
                      const std::vector<hb_port_counts>& before, const char* label) {
  int errors = env.errors;
  std::vector<hb_port_counts> expected = expected_port_counts(env, run_cfg);
  std::vector<hb_port_counts> now = port_counts(env);
  for (int i = 0; i < env.nmem; i++) {
    uint64_t reads = now[i].reads - before[i].reads;
    uint64_t writes = now[i].writes - before[i].writes;
    uint64_t dual = now[i].dual - before[i].dual;
    env.check(reads == expected[i].reads && writes == expected[i].writes &&
                  dual == expected[i].dual,
              "%s: mem %d saw %llu test reads, %llu test writes and %llu cycles with both, the "
              "model says %llu, %llu and %llu",
              label, i, static_cast<unsigned long long>(reads),
              static_cast<unsigned long long>(writes), static_cast<unsigned long long>(dual),
              static_cast<unsigned long long>(expected[i].reads),
              static_cast<unsigned long long>(expected[i].writes),
              static_cast<unsigned long long>(expected[i].dual));
  }
  return env.errors - errors;
}

uint32_t two_port_mask(hb_tb_env& env) {
  uint32_t mask = 0;
  for (int i = 0; i < env.nmem; i++)
    if (env.mems[i].ports == 2) mask |= 1u << i;
  return mask;
}

// The hooks hold the edges by a shared pointer, so they stay valid after the timer goes
hb_run_timer::hb_run_timer(hb_tb_env& env) : env_(env), state_(new edges) {
  std::shared_ptr<edges> state = state_;
  hb_tb_env* environment = &env;
  env.before_clk.push_back([state, environment] {
    const Vhb_top& top = *environment->top;
    if (state->armed && !state->start_edge && top.psel && top.penable && top.pwrite &&
        top.paddr == hb_reg::cmd && (top.pwdata & hb_reg::cmd_start))
      state->start_edge = environment->clk_cycles + 1;
  });
  env.after_clk.push_back([state, environment] {
    if (state->armed && state->start_edge && !state->irq_edge &&
        environment->irq_rise_cycle == environment->clk_cycles)
      state->irq_edge = environment->clk_cycles;
  });
}

void hb_run_timer::arm() {
  state_->armed = true;
  state_->start_edge = 0;
  state_->irq_edge = 0;
}

bool hb_run_timer::wait(uint64_t max_cycles) {
  env_.wait_for([&] { return state_->irq_edge != 0; }, max_cycles);
  state_->armed = false;
  return state_->start_edge && state_->irq_edge;
}

std::vector<hb_fault> campaign_faults(hb_tb_env& env, int mem) {
  std::vector<hb_fault> all = hb_fault_campaign(env.mems[mem], env.build.spare_rows,
                                                env.build.spare_cols, env.seed_name, false);
  std::vector<hb_fault> kept;
  for (const auto& fault : all) {
    switch (fault.kind) {
      case hb_fault_kind::stuck_at:
      case hb_fault_kind::transition:
      case hb_fault_kind::decoder_no_access:
      case hb_fault_kind::decoder_many_to_one:
      case hb_fault_kind::decoder_one_to_many:
        kept.push_back(fault);
        break;
      default:
        break;
    }
  }
  return kept;
}

// The masters' copies of a faulty memory are no longer trustworthy once the fault goes
void clear_faults(hb_tb_env& env) {
  for (int i = 0; i < env.nmem; i++) {
    if (env.srams[i]->mem.faults().empty()) continue;
    env.srams[i]->mem.clear_faults();
    env.masters[i]->forget();
  }
}
