// Random functional traffic checked against the master's own writes, on one port or two
#include "hb_tb_master.h"

#include "hb_tb_bits.h"
#include "hb_tb_sram.h"

hb_tb_master::hb_tb_master(hb_tb_env& env_ref, int memory)
    : env(env_ref), index(memory), cfg(env_ref.mems[memory]), two_port_(cfg.ports == 2) {
  width_mask_ = hb_word::ones(cfg.width);
  shadow_.resize(cfg.depth);
  for (int k = 0; k < 8; k++) hot_.push_back(static_cast<uint32_t>(env.rng() % cfg.depth));
  hot_[0] = 0;
  hot_[1] = cfg.depth - 1;
}

void hb_tb_master::forget() {
  clear_shadow();
  reads_.clear();
}

hb_tb_master::shadow_word& hb_tb_master::shadow(uint32_t addr) {
  shadow_word& word = shadow_[addr];
  if (word.epoch != shadow_epoch_) {
    word = shadow_word();
    word.epoch = shadow_epoch_;
  }
  return word;
}

void hb_tb_master::sample() {
  const Vhb_top& top = *env.top;
  req_ = get_bit(top.own_req, index);
  bool intact = get_bit(top.own_intact, index);

  // Returning read data
  while (!reads_.empty() && reads_.front().due <= static_cast<int64_t>(env.clk_cycles)) {
    const pending_read& read = reads_.front();
    if (read.due == static_cast<int64_t>(env.clk_cycles)) {
      hb_word got = get_word(top.fn_rdata, cfg.doff, cfg.width);
      hb_word diff = (got ^ read.expect) & read.known;
      // A memory with an injected fault is allowed to lose the master's data
      bool faulty = !env.srams[index]->mem.faults().empty();
      if (!faulty) checked_reads++;
      if (diff.any() && !faulty) {
        data_errors++;
        env.error("mem %d functional read of address %u returned %s, expected %s on bits %s",
                  index, read.addr, got.hex(cfg.width).c_str(), read.expect.hex(cfg.width).c_str(),
                  read.known.hex(cfg.width).c_str());
      }
    }
    reads_.pop_front();
  }

  if (!env.rst_n()) {
    reads_.clear();
    if (env.por_en) clear_shadow();
  }

  // Ownership protocol
  if (req_ && !req_prev_ && gnt_)
    env.error("mem %d own_req rose while own_gnt was high", index);
  switch (mode) {
    case state::own:
      if (req_) {
        mode = state::draining;
        int span = grant_delay_max - grant_delay_min;
        grant_wait_ = grant_delay_min;
        if (grant_delay_max > 0 && span > 0)
          grant_wait_ += static_cast<int>(env.rng() % (span + 1));
      }
      break;
    case state::draining:
      if (!req_) {
        mode = state::own;
      } else if (reads_.empty()) {
        if (grant_wait_ > 0) {
          grant_wait_--;
        } else {
          gnt_ = true;
          granted_cycles_ = 0;
          mode = state::granted;
        }
      }
      break;
    case state::granted:
    case state::releasing:
      if (!req_) {
        windows++;
        last_intact = intact;
        last_intact_cycle = env.clk_cycles;
        if (intact) {
          intact_windows++;
        } else {
          lost_windows++;
          clear_shadow();
        }
        if (stale_grant) {
          linger_left_ = stale_grant;
          stale_grants++;
          mode = state::lingering;
        } else {
          gnt_ = false;
          mode = state::own;
        }
      } else if (mode == state::granted) {
        granted_cycles_++;
        if ((release_after && granted_cycles_ >= release_after) ||
            (release_when && release_when())) {
          gnt_ = false;
          releases_asked++;
          mode = state::releasing;
        }
      }
      break;
    case state::lingering:
      if (--linger_left_ == 0) {
        gnt_ = false;
        mode = state::own;
      }
      break;
  }
  req_prev_ = req_;
}

void hb_tb_master::drive() {
  Vhb_top& top = *env.top;
  set_bit(top.own_gnt, index, gnt_);
  driving_read = false;
  driving_write = false;
  bool may_access = (mode == state::own || mode == state::lingering) && traffic && top.ready &&
                    top.rst_n;
  if (may_access && static_cast<int>(env.rng() % 100) < access_percent)
    issue();
  else
    drive_idle();
}

void hb_tb_master::drive_idle() {
  Vhb_top& top = *env.top;
  set_bit(top.fn_ce, index, !cfg.ce_pol);
  // The write enable of a register file is a port of its own, so it must stay off too
  set_bit(top.fn_we, index, two_port_ ? !cfg.we_pol : env.rng() & 1);
  set_bits(top.fn_addr, cfg.aoff, cfg.aw, env.rng());
  if (two_port_) set_bits(top.fn_waddr, cfg.waoff, cfg.aw, env.rng());
  hb_word junk;
  junk.lo = env.rng();
  junk.hi = env.rng();
  set_word(top.fn_wdata, cfg.doff, cfg.width, junk & width_mask_);
  junk.lo = env.rng();
  junk.hi = env.rng();
  set_word(top.fn_bmask, cfg.doff, cfg.width, junk & width_mask_);
}

uint32_t hb_tb_master::pick_address() {
  return (env.rng() & 1) ? hot_[env.rng() % hot_.size()]
                         : static_cast<uint32_t>(env.rng() % cfg.depth);
}

void hb_tb_master::drive_write(uint32_t addr) {
  Vhb_top& top = *env.top;
  shadow_word& word = shadow(addr);
  hb_word data;
  data.lo = env.rng();
  data.hi = env.rng();
  data = data & width_mask_;
  hb_word mask = width_mask_;
  if (env.rng() % 4 == 0) {
    mask.lo = env.rng();
    mask.hi = env.rng();
    mask = mask & width_mask_;
  }
  set_bit(top.fn_we, index, cfg.we_pol);
  set_word(top.fn_wdata, cfg.doff, cfg.width, data);
  set_word(top.fn_bmask, cfg.doff, cfg.width, cfg.mask_pol ? mask : (~mask & width_mask_));
  word.value = (word.value & ~mask) | (data & mask);
  word.known = word.known | mask;
}

void hb_tb_master::expect_read(uint32_t addr) {
  const shadow_word& word = shadow(addr);
  pending_read read;
  read.addr = addr;
  read.due = static_cast<int64_t>(env.clk_cycles) + cfg.rlat;
  read.expect = word.value;
  read.known = word.known;
  reads_.push_back(read);
}

void hb_tb_master::drive_junk_write_data() {
  Vhb_top& top = *env.top;
  hb_word junk;
  junk.lo = env.rng();
  junk.hi = env.rng();
  set_word(top.fn_wdata, cfg.doff, cfg.width, junk & width_mask_);
  set_word(top.fn_bmask, cfg.doff, cfg.width, (~junk) & width_mask_);
}

void hb_tb_master::issue() {
  if (two_port_) {
    issue_two_port();
    return;
  }
  Vhb_top& top = *env.top;
  uint32_t addr = pick_address();
  bool write = env.rng() & 1;
  set_bit(top.fn_ce, index, cfg.ce_pol);
  set_bits(top.fn_addr, cfg.aoff, cfg.aw, addr);
  if (write) {
    drive_write(addr);
    writes_issued++;
    driving_write = true;
  } else {
    set_bit(top.fn_we, index, !cfg.we_pol);
    drive_junk_write_data();
    expect_read(addr);
    reads_issued++;
    driving_read = true;
  }
}

// A read, a write or both, never both on one word
void hb_tb_master::issue_two_port() {
  Vhb_top& top = *env.top;
  int choice = static_cast<int>(env.rng() % 3);
  bool read = choice != 1;
  bool write = choice != 0;
  uint32_t raddr = pick_address();
  uint32_t waddr = pick_address();
  if (read && write && waddr == raddr)
    waddr = (raddr + 1 + env.rng() % (cfg.depth - 1)) % cfg.depth;

  set_bit(top.fn_ce, index, read ? cfg.ce_pol : !cfg.ce_pol);
  set_bits(top.fn_addr, cfg.aoff, cfg.aw, read ? raddr : env.rng());
  if (read) {
    expect_read(raddr);
    reads_issued++;
    driving_read = true;
  }
  set_bits(top.fn_waddr, cfg.waoff, cfg.aw, write ? waddr : env.rng());
  if (write) {
    drive_write(waddr);
    writes_issued++;
    driving_write = true;
  } else {
    set_bit(top.fn_we, index, !cfg.we_pol);
    drive_junk_write_data();
  }
  if (read && write) dual_issued++;
}
