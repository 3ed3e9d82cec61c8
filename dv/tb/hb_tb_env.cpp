// Clock scheduler, resets and reporting
#include "hb_tb_env.h"

#include <cstdarg>
#include <cstdio>
#include <cstdlib>

#include "hb_tb_apb.h"
#include "hb_tb_bits.h"
#include "hb_tb_fuse.h"
#include "hb_tb_master.h"
#include "hb_tb_sram.h"
#include "hb_tb_tap.h"

hb_tb_env::hb_tb_env(int argc, char** argv)
    : context(new VerilatedContext),
      build(hb_cfg_build::build),
      mems(hb_cfg_build::mems),
      nmem(hb_cfg_build::build.nmem) {
  for (int i = 1; i < argc; i++) args_.push_back(argv[i]);
  context->commandArgs(argc, argv);
  // Assertion failures come back as errors of the test instead of stopping the process
  context->fatalOnError(false);
  seed_name = plusarg("seed", "1");
  seed = hash_seed(seed_name);
  rng.seed(seed);
  top.reset(new Vhb_top(context.get(), "hb_top"));
  watchdog_cycles = plusarg_int("watchdog", watchdog_cycles);

  // pclk and tck are a little off round periods, so their phase against clk drifts
  // through every offset during a test. Edges that meet are taken clk, pclk, tck.
  clk.period = 12500;
  clk.next = 6250;
  pclk.period = plusarg_int("pclk_ps", 15013);
  pclk.next = 1700 + 97 * (seed % 89);
  tck.period = 50010;
  tck.next = 3320 + 89 * ((seed >> 8) % 211);

  // Pins start quiet with every reset asserted
  top->clk = 0;
  top->pclk = 0;
  top->tck = 0;
  top->tms = 1;
  top->tdi = 0;
  top->psel = 0;
  top->penable = 0;
  top->pwrite = 0;
  top->paddr = 0;
  top->pprot = 0;
  top->pstrb = 0;
  top->pwdata = 0;
  top->por_en = 0;
  top->por_repair_en = 0;
  top->fuse_rdata = 0;
  top->fuse_busy = 0;

  for (int i = 0; i < nmem; i++) srams.emplace_back(new hb_tb_sram(*this, i));
  for (int i = 0; i < nmem; i++) masters.emplace_back(new hb_tb_master(*this, i));
  fuse.reset(new hb_tb_fuse(*this));
  apb.reset(new hb_tb_apb(*this));
  tap.reset(new hb_tb_tap(*this));
  for (auto& master : masters) master->drive();
  for (auto& sram : srams) sram->drive();

  // The resets must fall after time zero, or the simulator never sees the edge that
  // applies them and the flops keep their random start values until the first clock
  top->rst_n = 1;
  top->presetn = 1;
  top->trst_n = 1;
  top->eval();
  top->rst_n = 0;
  top->presetn = 0;
  top->trst_n = 0;
  top->eval();
}

hb_tb_env::~hb_tb_env() { top->final(); }

std::string hb_tb_env::plusarg(const std::string& name, const std::string& fallback) const {
  std::string key = "+" + name + "=";
  for (const auto& arg : args_)
    if (arg.compare(0, key.size(), key) == 0) return arg.substr(key.size());
  std::string flag = "+" + name;
  for (const auto& arg : args_)
    if (arg == flag) return "1";
  return fallback;
}

uint64_t hb_tb_env::plusarg_int(const std::string& name, uint64_t fallback) const {
  std::string text = plusarg(name);
  if (text.empty()) return fallback;
  return std::strtoull(text.c_str(), nullptr, 0);
}

uint64_t hb_tb_env::hash_seed(const std::string& text) {
  bool numeric = !text.empty();
  for (char c : text)
    if (c < '0' || c > '9') numeric = false;
  if (numeric) return std::strtoull(text.c_str(), nullptr, 10);
  uint64_t hash = 1469598103934665603ull;
  for (char c : text) {
    hash ^= static_cast<uint8_t>(c);
    hash *= 1099511628211ull;
  }
  return hash & 0x7FFFFFFF;
}

std::string hb_tb_env::stamp() const {
  char text[64];
  std::snprintf(text, sizeof text, "[%.1f ns clk %llu]", now_ps / 1000.0,
                static_cast<unsigned long long>(clk_cycles));
  return text;
}

void hb_tb_env::error(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  report(format, text);
}

// A repeating check prints its first few hits only, so other failures stay visible
void hb_tb_env::report(const char* kind, const char* text) {
  errors++;
  int& seen = error_kinds_[kind];
  if (++seen > 4 || printed_errors_ >= error_limit) return;
  printed_errors_++;
  std::printf("ERROR %s %s\n", stamp().c_str(), text);
  if (seen == 4) std::printf("ERROR the check above fails again and is counted, not printed\n");
  std::fflush(stdout);
}

void hb_tb_env::info(const char* format, ...) {
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  std::printf("INFO  %s %s\n", stamp().c_str(), text);
  std::fflush(stdout);
}

bool hb_tb_env::check(bool condition, const char* format, ...) {
  if (condition) return true;
  char text[1024];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof text, format, args);
  va_end(args);
  report(format, text);
  return false;
}

// Event loop

void hb_tb_env::step() {
  uint64_t next = clk.next;
  int which = 0;
  if (pclk.next < next) {
    next = pclk.next;
    which = 1;
  }
  if (!tck_external && tck.next < next) {
    next = tck.next;
    which = 2;
  }
  now_ps = next;
  context->time(now_ps);
  switch (which) {
    case 0:
      clk.next += clk.period;
      clk_edge();
      break;
    case 1:
      pclk.next += pclk.period;
      pclk_edge();
      break;
    default:
      tck.next += tck.period / 2;
      if (tck.level)
        tck_fall();
      else
        tck_rise();
      break;
  }
}

// The falling edges of clk and pclk are folded into the eval after the rising edge,
// because nothing in those domains uses the falling edge
void hb_tb_env::clk_edge() {
  if (bist_reset_applied) {
    ready_seen = top->ready;
    for (auto& hook : before_clk) hook();
    for (auto& sram : srams) sram->sample();
    for (auto& master : masters) master->sample();
    fuse->sample();

    // fn_rdata is a combinational copy of mem_rdata
    for (int lsb = 0; lsb < build.dw_sum; lsb += 32) {
      int width = build.dw_sum - lsb < 32 ? build.dw_sum - lsb : 32;
      if (get_bits(top->fn_rdata, lsb, width) != get_bits(top->mem_rdata, lsb, width)) {
        error("fn_rdata differs from mem_rdata at bits %d and up", lsb);
        break;
      }
    }
  }

  top->clk = 1;
  top->eval();
  clk_cycles++;
  if (!top->rst_n) bist_reset_applied = true;

  for (auto& sram : srams) sram->drive();
  for (auto& master : masters) master->drive();
  fuse->drive();
  top->clk = 0;
  top->eval();

  if (top->irq && !irq_last) irq_rise_cycle = clk_cycles;
  irq_last = top->irq;
  for (auto& hook : after_clk) hook();

  if (context->errorCount() > 0)
    throw hb_tb_fatal("a SystemVerilog assertion or $error fired (" +
                      std::to_string(context->errorCount()) + " so far)");
  if (clk_cycles > watchdog_cycles)
    throw hb_tb_fatal("cycle watchdog expired after " + std::to_string(watchdog_cycles) +
                      " clk cycles");
}

void hb_tb_env::pclk_edge() {
  apb->sample();
  top->pclk = 1;
  top->eval();
  pclk_cycles++;
  apb->drive();
  top->pclk = 0;
  top->eval();
}

void hb_tb_env::tck_rise() {
  tap->rise_sample();
  top->tck = 1;
  tck.level = true;
  top->eval();
  tck_cycles++;
}

// tms and tdi only matter at the rising edge, so they change with the falling edge in one
// evaluation
void hb_tb_env::tck_fall() {
  tap->fall_drive();
  top->tck = 0;
  tck.level = false;
  top->eval();
}

void hb_tb_env::run_cycles(uint64_t cycles) {
  uint64_t end = clk_cycles + cycles;
  while (clk_cycles < end) step();
}

void hb_tb_env::run_pclk(uint64_t cycles) {
  uint64_t end = pclk_cycles + cycles;
  while (pclk_cycles < end) step();
}

void hb_tb_env::run_tck(uint64_t cycles) {
  uint64_t end = tck_cycles + cycles;
  while (tck_cycles < end) step();
}

void hb_tb_env::run_until_time(uint64_t time_ps) {
  while (true) {
    uint64_t next = clk.next < pclk.next ? clk.next : pclk.next;
    if (!tck_external && tck.next < next) next = tck.next;
    if (next > time_ps) break;
    step();
  }
  now_ps = time_ps > now_ps ? time_ps : now_ps;
}

bool hb_tb_env::wait_for(const std::function<bool()>& done, uint64_t max_cycles) {
  uint64_t end = clk_cycles + max_cycles;
  while (!done()) {
    if (clk_cycles >= end) return false;
    step();
  }
  return true;
}

// Resets

// An APB access is served normally only when its setup phase starts at least 3 pclk cycles
// after the release, so the requester holds back until then. A TAP scan started after the
// release reaches Update-DR later than that anyway.
void hb_tb_env::set_rst_n(bool level) {
  if (!level) ready_seen = false;
  if (!level && top->rst_n) rst_assert_ps = now_ps;
  if (level && !top->rst_n) {
    rst_release_cycle = clk_cycles;
    rst_release_ps = now_ps;
    apb->hold_until(now_ps + 3 * pclk.period);
    for (auto& sram : srams)
      if (sram->snapshot_armed()) sram->take_snapshot();
  }
  context->time(now_ps);
  top->rst_n = level;
  top->eval();
}

bool hb_tb_env::settling_after_rst_n(uint64_t time_ps, uint64_t period_ps) const {
  if (!top->rst_n) return true;
  return time_ps >= rst_assert_ps && time_ps < rst_release_ps + bist_settle_cycles * period_ps;
}

// The block releases each reset through a synchronizer, so the requester and the TAP
// driver stay quiet for a few cycles after a release to avoid talking to logic that is
// still in reset
void hb_tb_env::set_presetn(bool level) {
  bool release = level && !top->presetn;
  context->time(now_ps);
  top->presetn = level;
  if (!level) apb->reset();
  if (release) apb->hold(4);
  top->eval();
}

void hb_tb_env::set_trst_n(bool level) {
  bool release = level && !top->trst_n;
  context->time(now_ps);
  top->trst_n = level;
  if (!level) tap->reset();
  if (release) tap->queue_reset();
  top->eval();
}

uint64_t hb_tb_env::por_cycle_bound() const {
  // Every group runs as one session, so a pass lasts about 10 times the deepest memory of
  // the group. Power-on repair runs up to R+C+1 passes per group, each followed by an
  // allocation and a broadcast, after the fuse load and the first broadcast. Before them
  // the spare test of the group runs one pass per spare kind, each after its image
  // broadcast, and broadcasts the table once more.
  uint64_t chain = 0;
  for (int i = 0; i < nmem; i++)
    chain += build.spare_rows * (1 + mems[i].raw) + build.spare_cols * (1 + mems[i].bw);
  uint64_t broadcast = 2 * chain + 16;
  uint64_t passes = top->por_repair_en ? build.spare_rows + build.spare_cols + 1 : 1;
  uint64_t images = top->por_repair_en ? (build.spare_cols > 0 ? 2 : 1) : 0;
  uint64_t total = 20000 + 4ull * build.fuse_words + broadcast;
  for (int group = 0; group < build.ngrp; group++) {
    int deepest = 0;
    for (int i = 0; i < nmem; i++)
      if (mems[i].group == group && mems[i].depth > deepest) deepest = mems[i].depth;
    total += (passes + images) * (12ull * deepest + 2000 + broadcast);
    if (images > 0) total += broadcast;
  }
  return total;
}

bool hb_tb_env::wait_ready(uint64_t max_cycles) {
  bool risen = wait_for([this] { return top->ready != 0; }, max_cycles);
  if (risen) ready_rise_cycle = clk_cycles;
  return risen;
}

bool hb_tb_env::power_up(bool por, bool por_repair) {
  por_en = por;
  top->por_en = por;
  top->por_repair_en = por_repair;
  if (top->rst_n) rst_assert_ps = now_ps;
  top->rst_n = 0;
  top->presetn = 0;
  top->trst_n = 0;
  apb->reset();
  tap->reset();
  for (auto& sram : srams) sram->power_on_reset();
  for (auto& master : masters) master->forget();
  top->eval();

  // Resets leave in random order, each at a random time
  run_cycles(4 + rng() % 4);
  uint64_t base = now_ps;
  uint64_t times[3] = {base + 1000 + rng() % 60000, base + 1000 + rng() % 60000,
                       base + 1000 + rng() % 60000};
  bool released[3] = {false, false, false};
  for (int done = 0; done < 3; done++) {
    int pick = -1;
    for (int r = 0; r < 3; r++)
      if (!released[r] && (pick < 0 || times[r] < times[pick])) pick = r;
    run_until_time(times[pick]);
    released[pick] = true;
    if (pick == 0) set_rst_n(true);
    if (pick == 1) set_presetn(true);
    if (pick == 2) set_trst_n(true);
  }

  uint64_t limit = por ? por_cycle_bound() : 40;
  if (!wait_ready(limit)) {
    error("ready did not rise within %llu cycles of the reset release (por_en %d)",
          static_cast<unsigned long long>(limit), por ? 1 : 0);
    return false;
  }
  info("ready rose %llu clk edges after the release of rst_n (por_en %d)",
       static_cast<unsigned long long>(ready_rise_cycle - rst_release_cycle), por ? 1 : 0);
  if (!por)
    check(ready_rise_cycle - rst_release_cycle <= 16,
          "with por_en low, ready rose %llu cycles after rst_n was released, limit 16",
          static_cast<unsigned long long>(ready_rise_cycle - rst_release_cycle));
  return true;
}
