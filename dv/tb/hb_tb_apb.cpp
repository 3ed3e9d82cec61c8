// APB4 requester
#include "hb_tb_apb.h"

hb_tb_apb::hb_tb_apb(hb_tb_env& env_ref) : env(env_ref) {}

void hb_tb_apb::reset() {
  if (current_) {
    current_->dropped = true;
    current_->done = true;
    current_->done_ps = env.now_ps;
  }
  for (auto& xfer : queue_) {
    xfer->dropped = true;
    xfer->done = true;
  }
  queue_.clear();
  current_.reset();
  phase_ = phase::idle;
  idle_left_ = 0;
  env.top->psel = 0;
  env.top->penable = 0;
}

std::shared_ptr<hb_apb_xfer> hb_tb_apb::issue(bool write, uint32_t addr, uint32_t data,
                                             uint8_t strb) {
  auto xfer = std::make_shared<hb_apb_xfer>();
  xfer->write = write;
  xfer->addr = addr;
  xfer->wdata = data;
  xfer->strb = write ? strb : 0;
  if (!env.presetn()) {
    xfer->dropped = true;
    xfer->done = true;
    return xfer;
  }
  queue_.push_back(xfer);
  return xfer;
}

void hb_tb_apb::sample() {
  Vhb_top& top = *env.top;
  if (!env.presetn()) return;
  if (phase_ != phase::access) return;
  if (!env.rst_n()) current_->bist_reset_seen = true;
  if (!top.pready) {
    if (++current_->waits > wait_limit) {
      env.error("APB %s of 0x%03x got no PREADY in %d cycles", current_->write ? "write" : "read",
                current_->addr, wait_limit);
      current_->dropped = true;
      current_->done = true;
      current_->done_ps = env.now_ps;
      phase_ = phase::finished;
    }
    return;
  }
  current_->slverr = top.pslverr;
  current_->rdata = current_->write ? 0 : top.prdata;
  current_->done = true;
  current_->done_ps = env.now_ps;
  transfers++;
  if (check_waits && env.rst_n() && !current_->bist_reset_seen) {
    if (!current_->slverr && current_->waits < 2)
      env.error("APB access to 0x%03x completed with %d wait states, at least 2 expected",
                current_->addr, current_->waits);
    if (current_->waits > 16 && !env.settling_after_rst_n(current_->setup_ps, env.pclk.period))
      env.error("APB access to 0x%03x took %d wait states, at most 16 expected", current_->addr,
                current_->waits);
  }
  if (current_->slverr && !current_->write && top.prdata != 0)
    env.error("APB read of 0x%03x with PSLVERR returned 0x%08x, zero expected", current_->addr,
              top.prdata);
  phase_ = phase::finished;
}

void hb_tb_apb::drive() {
  Vhb_top& top = *env.top;
  if (!env.presetn()) {
    top.psel = 0;
    top.penable = 0;
    return;
  }
  if (phase_ == phase::setup) {
    top.penable = 1;
    phase_ = phase::access;
    return;
  }
  if (phase_ == phase::access) return;
  if (phase_ == phase::finished) {
    current_.reset();
    idle_left_ = max_idle > 0 ? static_cast<int>(env.rng() % (max_idle + 1)) : 0;
    phase_ = phase::idle;
  }
  if (idle_left_ > 0 || queue_.empty() || env.now_ps < not_before_ps_) {
    if (idle_left_ > 0) idle_left_--;
    top.psel = 0;
    top.penable = 0;
    top.pwrite = env.rng() & 1;
    top.paddr = env.rng() & 0xFFF;
    top.pwdata = static_cast<uint32_t>(env.rng());
    top.pstrb = env.rng() & 0xF;
    top.pprot = env.rng() & 7;
    return;
  }
  current_ = queue_.front();
  queue_.pop_front();
  current_->setup_pclk = env.pclk_cycles;
  current_->setup_ps = env.now_ps;
  top.psel = 1;
  top.penable = 0;
  top.pwrite = current_->write;
  top.paddr = current_->addr & 0xFFF;
  top.pwdata = current_->write ? current_->wdata : static_cast<uint32_t>(env.rng());
  top.pstrb = current_->strb;
  top.pprot = env.rng() & 7;
  phase_ = phase::setup;
}

bool hb_tb_apb::wait(const std::shared_ptr<hb_apb_xfer>& xfer, uint64_t max_cycles) {
  if (!env.wait_for([&] { return xfer->done; }, max_cycles))
    throw hb_tb_fatal("APB transfer did not finish");
  return !xfer->dropped;
}

uint32_t hb_tb_apb::read(uint32_t addr, bool* slverr) {
  auto xfer = issue(false, addr);
  wait(xfer);
  if (slverr) *slverr = xfer->slverr || xfer->dropped;
  return xfer->rdata;
}

bool hb_tb_apb::write(uint32_t addr, uint32_t data, uint8_t strb) {
  auto xfer = issue(true, addr, data, strb);
  wait(xfer);
  return xfer->slverr || xfer->dropped;
}
