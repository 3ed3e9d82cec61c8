// SRAM and register file pins, read latency, repair port and the functional-mode check
#include "hb_tb_sram.h"

#include "hb_tb_bits.h"

hb_tb_sram::hb_tb_sram(hb_tb_env& env_ref, int memory)
    : env(env_ref),
      index(memory),
      cfg(env_ref.mems[memory]),
      two_port(env_ref.mems[memory].ports == 2),
      mem(env_ref.mems[memory], env_ref.build.spare_rows, env_ref.build.spare_cols) {
  shift.assign(mem.repair_length(), 0);
  power_on_reset();
}

void hb_tb_sram::power_on_reset() {
  mem.randomize(env.seed * 131 + index);
  mem.set_repair_bits(0);
  for (auto& bit : shift) bit = env.rng() & 1;
  rdata_.lo = env.rng();
  rdata_.hi = env.rng();
  rdata_ = rdata_ & hb_word::ones(cfg.width);
  pipe_valid_ = false;
  window = false;
}

void hb_tb_sram::arm_snapshot() {
  snapshot_.reset();
  snapshot_armed_ = true;
}

void hb_tb_sram::take_snapshot() {
  snapshot_.reset(new hb_mem_model(mem));
  snapshot_cycle = env.clk_cycles;
  snapshot_armed_ = false;
}

bool hb_tb_sram::copy_of_functional() const {
  const Vhb_top& top = *env.top;
  if (get_bit(top.mem_ce, index) != get_bit(top.fn_ce, index)) return false;
  if (get_bit(top.mem_we, index) != get_bit(top.fn_we, index)) return false;
  if (get_bits(top.mem_addr, cfg.aoff, cfg.aw) != get_bits(top.fn_addr, cfg.aoff, cfg.aw))
    return false;
  if (get_word(top.mem_wdata, cfg.doff, cfg.width) != get_word(top.fn_wdata, cfg.doff, cfg.width))
    return false;
  if (get_word(top.mem_bmask, cfg.doff, cfg.width) != get_word(top.fn_bmask, cfg.doff, cfg.width))
    return false;
  if (two_port &&
      get_bits(top.mem_waddr, cfg.waoff, cfg.aw) != get_bits(top.fn_waddr, cfg.waoff, cfg.aw))
    return false;
  return true;
}

void hb_tb_sram::sample() {
  const Vhb_top& top = *env.top;
  bool req = get_bit(top.own_req, index);
  bool gnt = get_bit(top.own_gnt, index);
  bool ce = get_bit(top.mem_ce, index) == (cfg.ce_pol != 0);
  bool we = get_bit(top.mem_we, index) == (cfg.we_pol != 0);
  bool active = two_port ? ce || we : ce;

  // Which side may drive the pins at this edge
  if (!req) window = false;
  bool test_mode;
  if (!env.rst_n()) {
    test_mode = false;
  } else if (!env.ready_seen) {
    test_mode = true;
  } else {
    test_mode = window;
  }
  bool must_copy = !test_mode;
  bool copy = copy_of_functional();
  if (!must_copy && window && env.ready_seen && env.clk_cycles == window_edge && active && !copy) {
    mode_violations++;
    env.error("mem %d accessed in the first cycle of its window, before access is allowed",
              index);
  }
  if (must_copy && !copy) {
    mode_violations++;
    env.error("mem %d pins are not a copy of the functional pins in functional mode (%s)",
              index, env.rst_n() ? "after ready, no window" : "rst_n low");
  }
  if (req && gnt && !window && env.ready_seen) {
    window = true;
    window_edge = env.clk_cycles + 1;
    windows++;
    // The owner stopped before it raised grant, so nothing has changed the memory since
    if (snapshot_armed_) take_snapshot();
  }

  perform(test_mode && !copy);

  // Repair port
  bool shift_pin = top.rep_shift;
  bool update_pin = top.rep_update;
  bool capture_pin = top.rep_capture;
  if (shift_pin + update_pin + capture_pin > 1 && index == 0)
    env.error("more than one of rep_shift, rep_update and rep_capture is high");
  int length = static_cast<int>(shift.size());
  if (shift_pin && length > 0) {
    for (int k = 0; k < length - 1; k++) shift[k] = shift[k + 1];
    shift[length - 1] = get_bit(top.rep_sdi, index);
    if (corrupt_shift_bit >= 0 && corrupt_shift_bit < length) shift[corrupt_shift_bit] ^= 1;
    shifts++;
  } else if (update_pin) {
    uint64_t bits = 0;
    for (int k = 0; k < length; k++) bits |= static_cast<uint64_t>(shift[k] & 1) << k;
    if (corrupt_update_bit >= 0 && corrupt_update_bit < length) bits ^= 1ull << corrupt_update_bit;
    mem.set_repair_bits(bits);
    updates++;
    update_values.push_back(bits);
    update_cycles.push_back(env.clk_cycles);
  } else if (capture_pin) {
    uint64_t bits = mem.repair_bits();
    for (int k = 0; k < length; k++) shift[k] = (bits >> k) & 1;
    captures++;
  }
}

void hb_tb_sram::perform(bool test_access) {
  const Vhb_top& top = *env.top;
  bool ce = get_bit(top.mem_ce, index) == (cfg.ce_pol != 0);
  bool we = get_bit(top.mem_we, index) == (cfg.we_pol != 0);
  uint32_t addr = static_cast<uint32_t>(get_bits(top.mem_addr, cfg.aoff, cfg.aw));
  uint32_t waddr = two_port ? static_cast<uint32_t>(get_bits(top.mem_waddr, cfg.waoff, cfg.aw))
                            : addr;
  bool read = two_port ? ce : ce && !we;
  bool write = two_port ? we : ce && we;
  uint32_t depth = static_cast<uint32_t>(cfg.depth);

  // Port checks
  if (read && addr >= depth) {
    range_errors++;
    env.error("mem %d read at address %u, depth is %d", index, addr, cfg.depth);
    read = false;
  }
  if (write && waddr >= depth) {
    range_errors++;
    env.error("mem %d write at address %u, depth is %d", index, waddr, cfg.depth);
    write = false;
  }
  if (read && write && addr == waddr) {
    port_conflicts++;
    env.error("mem %d read and write ports both on address %u in one cycle (%s)", index, addr,
              test_access ? "test access" : "functional access");
  }

  hb_word data;
  hb_word mask;
  if (write) {
    data = get_word(top.mem_wdata, cfg.doff, cfg.width);
    mask = get_word(top.mem_bmask, cfg.doff, cfg.width);
    if (!cfg.mask_pol) mask = ~mask;
    mask = mask & hb_word::ones(cfg.width);
  }
  hb_word value = cycle(read, addr, write, waddr, data, mask) & hb_word::ones(cfg.width);

  // Counts and trace
  if (read) {
    if (test_access) {
      test_reads++;
      if (corrupt_read && test_reads >= corrupt_read && test_reads - corrupt_read < corrupt_count)
        value = value ^ corrupt_bits;
      if (trace_ops) ops.push_back({env.clk_cycles + 1, false, addr, value, hb_word()});
    } else {
      fn_reads++;
    }
  }
  if (write) {
    if (test_access) {
      test_writes++;
      if (trace_ops) ops.push_back({env.clk_cycles + 1, true, waddr, data, mask});
    } else {
      fn_writes++;
    }
  }
  if (read && write) (test_access ? test_dual : fn_dual)++;
  if (test_access && (read || write)) {
    if (!first_test_op_cycle) first_test_op_cycle = env.clk_cycles + 1;
    last_test_op_cycle = env.clk_cycles + 1;
  }

  // Read data appears after this edge for L = 1 and after the next one for L = 2, and
  // holds until the next read's data replaces it
  if (cfg.rlat == 1) {
    if (read) rdata_ = value;
  } else {
    if (pipe_valid_) rdata_ = pipe_;
    pipe_valid_ = read;
    pipe_ = value;
  }
}

hb_word hb_tb_sram::cycle(bool read, uint32_t addr, bool write, uint32_t waddr,
                          const hb_word& data, const hb_word& mask) {
  hb_word value;
  mem.tick();
  mem.cycle(read, addr, value, write, waddr, data, mask);
  return value;
}

void hb_tb_sram::drive() {
  Vhb_top& top = *env.top;
  set_word(top.mem_rdata, cfg.doff, cfg.width, rdata_);
  set_bit(top.rep_sdo, index, shift.empty() ? 0 : shift[0]);
}
