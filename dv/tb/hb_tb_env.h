// Simulation environment around one Verilated hb_top
#ifndef HB_TB_ENV_H
#define HB_TB_ENV_H

#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vhb_top.h"
#include "hb_cfg_types.h"
#include "hb_tb_build.h"
#include "verilated.h"

class hb_tb_sram;
class hb_tb_master;
class hb_tb_fuse;
class hb_tb_apb;
class hb_tb_tap;

struct hb_tb_fatal : std::runtime_error {
  explicit hb_tb_fatal(const std::string& what) : std::runtime_error(what) {}
};

struct hb_tb_clock {
  uint64_t period = 0;
  uint64_t next = 0;
  bool level = false;
};

class hb_tb_env {
 public:
  hb_tb_env(int argc, char** argv);
  ~hb_tb_env();

  // Plusargs
  std::string plusarg(const std::string& name, const std::string& fallback = "") const;
  uint64_t plusarg_int(const std::string& name, uint64_t fallback) const;
  static uint64_t hash_seed(const std::string& text);

  // Time
  void step();
  void run_cycles(uint64_t cycles);
  void run_pclk(uint64_t cycles);
  void run_tck(uint64_t cycles);
  void run_until_time(uint64_t time_ps);
  bool wait_for(const std::function<bool()>& done, uint64_t max_cycles);

  // Resets and bring-up
  void set_rst_n(bool level);
  void set_presetn(bool level);
  void set_trst_n(bool level);
  bool rst_n() const { return top->rst_n; }
  bool presetn() const { return top->presetn; }
  bool trst_n() const { return top->trst_n; }
  bool power_up(bool por_en, bool por_repair_en = false);
  bool wait_ready(uint64_t max_cycles);
  uint64_t por_cycle_bound() const;
  bool settling_after_rst_n(uint64_t time_ps, uint64_t period_ps) const;

  // Reporting
  void error(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void info(const char* format, ...) __attribute__((format(printf, 2, 3)));
  bool check(bool condition, const char* format, ...) __attribute__((format(printf, 3, 4)));
  std::string stamp() const;

  // Design handles
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vhb_top> top;
  const hb_build_cfg& build;
  const hb_mem_cfg* mems;
  int nmem;
  std::mt19937_64 rng;
  uint64_t seed = 1;
  std::string seed_name;

  std::vector<std::unique_ptr<hb_tb_sram>> srams;
  std::vector<std::unique_ptr<hb_tb_master>> masters;
  std::unique_ptr<hb_tb_fuse> fuse;
  std::unique_ptr<hb_tb_apb> apb;
  std::unique_ptr<hb_tb_tap> tap;

  // Clocks, in picoseconds
  uint64_t now_ps = 0;
  hb_tb_clock clk;
  hb_tb_clock pclk;
  hb_tb_clock tck;
  bool tck_external = false;
  uint64_t clk_cycles = 0;
  uint64_t pclk_cycles = 0;
  uint64_t tck_cycles = 0;

  // An access this many cycles of its own clock after the release of rst_n may still
  // take extra wait states or polls while the crossing comes up
  static constexpr int bist_settle_cycles = 8;

  // Cycle watchdog of the whole test
  uint64_t watchdog_cycles = 2000000;

  // The BIST domain's reset reaches its flops at a fall of the synchronized reset, or at the
  // first clk edge with rst_n low when that reset starts low. Until then the design holds its
  // start state, so nothing is sampled.
  bool bist_reset_applied = false;

  // BIST domain state seen at the last clk edge
  bool ready_seen = false;
  bool por_en = false;
  uint64_t rst_release_cycle = 0;
  uint64_t rst_assert_ps = 0;
  uint64_t rst_release_ps = 0;
  uint64_t ready_rise_cycle = 0;
  uint64_t irq_rise_cycle = 0;
  bool irq_last = false;

  // Hooks: before the clk edge (pins as the flops see them) and after it
  std::vector<std::function<void()>> before_clk;
  std::vector<std::function<void()>> after_clk;

  int errors = 0;
  int error_limit = 40;

 private:
  void clk_edge();
  void pclk_edge();
  void tck_rise();
  void tck_fall();
  std::vector<std::string> args_;
  void report(const char* kind, const char* text);
  std::map<const char*, int> error_kinds_;
  int printed_errors_ = 0;
};

inline uint32_t hb_mem_mask(int count) {
  return count >= 32 ? 0xFFFFFFFFu : ((1u << count) - 1);
}

#endif
