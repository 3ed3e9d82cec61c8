// TAP driver: state tracking, scans and REGACC polling
#include "hb_tb_tap.h"

#include "hb_tb_regs.h"

hb_tap_state hb_tap_next(hb_tap_state state, bool tms) {
  using s = hb_tap_state;
  switch (state) {
    case s::reset: return tms ? s::reset : s::idle;
    case s::idle: return tms ? s::select_dr : s::idle;
    case s::select_dr: return tms ? s::select_ir : s::capture_dr;
    case s::capture_dr: return tms ? s::exit1_dr : s::shift_dr;
    case s::shift_dr: return tms ? s::exit1_dr : s::shift_dr;
    case s::exit1_dr: return tms ? s::update_dr : s::pause_dr;
    case s::pause_dr: return tms ? s::exit2_dr : s::pause_dr;
    case s::exit2_dr: return tms ? s::update_dr : s::shift_dr;
    case s::update_dr: return tms ? s::select_dr : s::idle;
    case s::select_ir: return tms ? s::reset : s::capture_ir;
    case s::capture_ir: return tms ? s::exit1_ir : s::shift_ir;
    case s::shift_ir: return tms ? s::exit1_ir : s::shift_ir;
    case s::exit1_ir: return tms ? s::update_ir : s::pause_ir;
    case s::pause_ir: return tms ? s::exit2_ir : s::pause_ir;
    case s::exit2_ir: return tms ? s::update_ir : s::shift_ir;
    case s::update_ir: return tms ? s::select_dr : s::idle;
  }
  return s::reset;
}

hb_tb_tap::hb_tb_tap(hb_tb_env& env_ref) : env(env_ref) {}

void hb_tb_tap::reset() {
  for (auto& op : queue_) {
    op->aborted = true;
    op->done = true;
  }
  queue_.clear();
  presented_.reset();
  state = hb_tap_state::reset;
  planned_ = hb_tap_state::reset;
  current_ir = hb_reg::ir_idcode;
  env.top->tms = 1;
}

void hb_tb_tap::rise_sample() {
  Vhb_top& top = *env.top;
  if (!env.trst_n()) {
    state = hb_tap_state::reset;
    return;
  }
  bool shifting = state == hb_tap_state::shift_dr || state == hb_tap_state::shift_ir;
  if (static_cast<bool>(top.tdo_en) != shifting)
    env.error("tdo_en is %d in TAP state %d", top.tdo_en, static_cast<int>(state));
  state = hb_tap_next(state, top.tms);
  if (presented_) {
    const hb_tap_bit& bit = presented_->bits[presented_index_];
    if (bit.capture) presented_->captured.push_back(top.tdo);
    presented_->position = presented_index_ + 1;
    if (state == hb_tap_state::update_dr) presented_->update_ps = env.now_ps;
    if (presented_->position == presented_->bits.size()) {
      presented_->done = true;
      if (!queue_.empty() && queue_.front() == presented_) queue_.pop_front();
    }
    presented_.reset();
  }
}

void hb_tb_tap::fall_drive() {
  Vhb_top& top = *env.top;
  while (!queue_.empty() && queue_.front()->position >= queue_.front()->bits.size()) {
    queue_.front()->done = true;
    queue_.pop_front();
  }
  if (queue_.empty() || !env.trst_n()) {
    top.tms = state == hb_tap_state::reset ? 1 : 0;
    top.tdi = env.rng() & 1;
    return;
  }
  presented_ = queue_.front();
  presented_index_ = presented_->position;
  top.tms = presented_->bits[presented_index_].tms;
  top.tdi = presented_->bits[presented_index_].tdi;
}

void hb_tb_tap::append(const std::shared_ptr<hb_tap_op>& op) {
  for (const auto& bit : op->bits) planned_ = hb_tap_next(planned_, bit.tms);
  if (op->bits.empty()) op->done = true;
  else queue_.push_back(op);
}

void hb_tb_tap::move_to_scan_start(std::vector<hb_tap_bit>& bits) {
  if (planned_ == hb_tap_state::reset) bits.push_back({0, 0, 0});
}

std::shared_ptr<hb_tap_op> hb_tb_tap::queue_reset() {
  auto op = std::make_shared<hb_tap_op>();
  for (int k = 0; k < 5; k++) op->bits.push_back({1, 0, 0});
  append(op);
  current_ir = hb_reg::ir_idcode;
  return op;
}

std::shared_ptr<hb_tap_op> hb_tb_tap::queue_ir(uint32_t value) {
  auto op = std::make_shared<hb_tap_op>();
  op->ir = true;
  move_to_scan_start(op->bits);
  op->bits.push_back({1, 0, 0});
  op->bits.push_back({1, 0, 0});
  op->bits.push_back({0, 0, 0});
  op->bits.push_back({0, 0, 0});
  for (int k = 0; k < hb_reg::ir_width; k++)
    op->bits.push_back({static_cast<uint8_t>(k == hb_reg::ir_width - 1),
                        static_cast<uint8_t>((value >> k) & 1), 1});
  op->bits.push_back({1, 0, 0});
  append(op);
  current_ir = value;
  return op;
}

std::shared_ptr<hb_tap_op> hb_tb_tap::queue_dr(const std::vector<uint8_t>& bits) {
  auto op = std::make_shared<hb_tap_op>();
  move_to_scan_start(op->bits);
  op->bits.push_back({1, 0, 0});
  op->bits.push_back({0, 0, 0});
  op->bits.push_back({0, 0, 0});
  for (size_t k = 0; k < bits.size(); k++)
    op->bits.push_back({static_cast<uint8_t>(k + 1 == bits.size()), bits[k], 1});
  op->bits.push_back({1, 0, 0});
  append(op);
  return op;
}

std::shared_ptr<hb_tap_op> hb_tb_tap::queue_idle(int cycles) {
  auto op = std::make_shared<hb_tap_op>();
  for (int k = 0; k < cycles; k++) op->bits.push_back({0, 0, 0});
  append(op);
  return op;
}

bool hb_tb_tap::wait(const std::shared_ptr<hb_tap_op>& op, uint64_t max_tck) {
  uint64_t end = env.tck_cycles + max_tck;
  while (!op->done) {
    if (env.tck_cycles >= end) throw hb_tb_fatal("TAP operation did not finish");
    env.step();
  }
  return !op->aborted;
}

uint32_t hb_tb_tap::ir_scan(uint32_t value) {
  auto op = queue_ir(value);
  queue_idle(1);
  wait(op);
  uint32_t captured = 0;
  for (size_t k = 0; k < op->captured.size(); k++) captured |= (op->captured[k] & 1u) << k;
  if (!op->aborted)
    env.check(captured == hb_reg::ir_capture, "IR scan captured 0x%x, 0x%x expected", captured,
              hb_reg::ir_capture);
  return captured;
}

std::vector<uint8_t> hb_tb_tap::dr_scan(const std::vector<uint8_t>& bits, int idle_after) {
  auto op = queue_dr(bits);
  auto idle = queue_idle(idle_after);
  wait(op);
  wait(idle);
  last_update_ps = op->update_ps;
  return op->captured;
}

uint32_t hb_tb_tap::read_idcode() {
  if (current_ir != hb_reg::ir_idcode) ir_scan(hb_reg::ir_idcode);
  std::vector<uint8_t> zeros(32, 0);
  auto captured = dr_scan(zeros, 1);
  uint32_t value = 0;
  for (size_t k = 0; k < captured.size() && k < 32; k++) value |= (captured[k] & 1u) << k;
  return value;
}

std::vector<uint8_t> hb_tb_tap::regacc_bits(bool go, bool write, uint32_t addr, uint32_t data) {
  std::vector<uint8_t> bits(hb_reg::ra_width, 0);
  for (int k = 0; k < 32; k++) bits[k] = (data >> k) & 1;
  uint32_t word = (addr >> 2) & 0x3FF;
  for (int k = 0; k < 10; k++) bits[32 + k] = (word >> k) & 1;
  bits[42] = write;
  bits[43] = go;
  return bits;
}

hb_regacc_status hb_tb_tap::decode(const std::vector<uint8_t>& bits) {
  hb_regacc_status status;
  for (int k = 0; k < 32 && k < static_cast<int>(bits.size()); k++)
    status.data |= (bits[k] & 1u) << k;
  auto bit = [&](int k) { return k < static_cast<int>(bits.size()) && (bits[k] & 1); };
  status.done = bit(32);
  status.busy = bit(33);
  status.refused = bit(34);
  status.error = bit(35);
  status.not_ready = bit(36);
  for (int k = 37; k < hb_reg::ra_width; k++) status.upper |= static_cast<uint32_t>(bit(k)) << (k - 37);
  return status;
}

hb_regacc_status hb_tb_tap::regacc_scan(bool go, bool write, uint32_t addr, uint32_t data,
                                        int idle_after) {
  if (current_ir != hb_reg::ir_regacc) ir_scan(hb_reg::ir_regacc);
  auto captured = dr_scan(regacc_bits(go, write, addr, data), idle_after);
  hb_regacc_status status = decode(captured);
  if (status.upper != 0)
    env.error("REGACC capture has bits 43:37 = 0x%x, zero expected", status.upper);
  return status;
}

hb_regacc_status hb_tb_tap::access(bool write, uint32_t addr, uint32_t data) {
  regacc_scan(true, write, addr, data, idle_count);
  uint64_t started_ps = last_update_ps;
  accesses++;
  hb_regacc_status status;
  int polls = 0;
  while (true) {
    status = regacc_scan(false, false, 0, 0, idle_count);
    polls++;
    if (polls == 1 && status.refused)
      env.error("REGACC %s of 0x%03x was refused with no access in flight",
                write ? "write" : "read", addr);
    if (status.done && !status.busy) break;
    busy_polls++;
    if (polls == 1 && strict_idle && idle_count >= hb_reg::ra_min_idle && !status.not_ready &&
        !env.settling_after_rst_n(started_ps, env.tck.period))
      env.error("REGACC %s of 0x%03x not done after %d Run-Test/Idle cycles (busy %d)",
                write ? "write" : "read", addr, idle_count, status.busy);
    if (polls >= poll_limit) {
      env.error("REGACC %s of 0x%03x still not done after %d polls", write ? "write" : "read",
                addr, polls);
      break;
    }
  }
  last_polls = polls;
  if (write && status.done && status.data != 0)
    env.error("REGACC write of 0x%03x returned data 0x%08x, zero expected", addr, status.data);
  return status;
}

uint32_t hb_tb_tap::read(uint32_t addr, bool* error) {
  hb_regacc_status status = access(false, addr, 0);
  if (error) *error = status.error || !status.done;
  return status.data;
}

bool hb_tb_tap::write(uint32_t addr, uint32_t data) {
  hb_regacc_status status = access(true, addr, data);
  return status.error || !status.done;
}
