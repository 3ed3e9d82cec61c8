// Reference model of the Hillsboro-MBIST engine: programs, sessions and predicted results.
#include "hb_ref_model.h"

#include <algorithm>
#include <stdexcept>
#include <utility>

namespace {

// Operation codes {kind[1:0], inv}
constexpr int W0 = 0;
constexpr int W1 = 1;
constexpr int R0 = 2;
constexpr int R1 = 3;
constexpr int P0 = 6;
constexpr int P1 = 7;

constexpr int UP = 0;
constexpr int DOWN = 1;

constexpr uint64_t HB_STEP_LIMIT = 1u << 24;

uint64_t field(uint64_t value, int lsb, int width) {
  return (value >> lsb) & ((1ull << width) - 1);
}

uint64_t march(std::initializer_list<int> ops, int dir, bool end = false) {
  hb_element element;
  int k = 0;
  for (int code : ops) {
    element.op_kind[k] = code >> 1;
    element.op_inv[k] = code & 1;
    ++k;
  }
  element.nops = k;
  element.dir = dir;
  element.end = end;
  return element.encode();
}

std::vector<uint64_t> finish(std::vector<uint64_t> program) {
  hb_element last = hb_element::decode(program.back());
  last.end = 1;
  program.back() = last.encode();
  return program;
}

std::vector<uint64_t> disturb_program() {
  std::vector<uint64_t> program;
  program.push_back(march({W1}, UP));
  program.push_back(march({R1}, UP));

  // One wordline pass per target row t, looped to the rows bound
  hb_element write_zero = hb_element::decode(march({W0}, UP));
  write_zero.amode = 1;
  program.push_back(write_zero.encode());

  hb_element hammer = hb_element::decode(march({R0}, UP));
  hammer.amode = 1;
  hammer.hammer = 2;
  program.push_back(hammer.encode());

  hb_element write_one = hb_element::decode(march({W1}, UP));
  write_one.amode = 1;
  program.push_back(write_one.encode());

  hb_element neighbors = hb_element::decode(march({R1}, UP));
  neighbors.amode = 2;
  neighbors.loop = 1;
  neighbors.lvl = 0;
  neighbors.lstart = 2;
  neighbors.lcount = 14;
  program.push_back(neighbors.encode());

  program.push_back(march({R1}, UP, true));
  return program;
}

// Procedure II: clear, then per set a loop of one pattern write and the base cell element.
// The last r0 finds a fall that the pattern blocks before the next step rewrites the cell.
std::vector<uint64_t> npsf_program() {
  std::vector<uint64_t> program;
  program.push_back(march({W0}, UP));
  for (int bg : {5, 6}) {
    hb_element write = hb_element::decode(march({W0}, UP));
    write.bg = bg;
    int start = static_cast<int>(program.size());
    program.push_back(write.encode());

    hb_element base = hb_element::decode(march({R0, W1, R1, W0, R0}, UP));
    base.bg = bg;
    base.loop = 1;
    base.lvl = 0;
    base.lstart = start;
    base.lcount = 1;
    program.push_back(base.encode());
  }
  return finish(program);
}

// Two-port March: March C- on the checkerboard with pairs that write each word's own value
uint64_t pair_march(std::initializer_list<int> ops, int dir, int prow, int pcol, int pol,
                    bool end = false) {
  hb_element element = hb_element::decode(march(ops, dir, end));
  element.bg = 1;
  element.prow = prow;
  element.pcol = pcol;
  element.ppol = pol;
  element.spol = pol;
  return element.encode();
}

std::vector<uint64_t> twoport_program() {
  return {pair_march({W0, P0, P1}, UP, 0, 1, 0),     pair_march({R0, P1, P0, W1}, UP, 1, 0, 0),
          pair_march({R1, P1, P0, W0}, UP, 2, 0, 1), pair_march({R0, W1}, DOWN, 0, 0, 0),
          pair_march({R1, W0}, DOWN, 0, 0, 0),       pair_march({R0}, UP, 0, 0, 0, true)};
}

std::vector<std::vector<uint64_t>> make_rom() {
  std::vector<std::vector<uint64_t>> rom(32);
  rom[HB_ALG_MATS] = finish({march({W0}, UP), march({R0, W1}, UP), march({R1}, UP)});
  rom[HB_ALG_MATSP] = finish({march({W0}, UP), march({R0, W1}, UP), march({R1, W0}, DOWN)});
  rom[HB_ALG_MATSPP] =
      finish({march({W0}, UP), march({R0, W1}, UP), march({R1, W0, R0}, DOWN)});
  rom[HB_ALG_MARCHX] = finish(
      {march({W0}, UP), march({R0, W1}, UP), march({R1, W0}, DOWN), march({R0}, UP)});
  rom[HB_ALG_MARCHCM] =
      finish({march({W0}, UP), march({R0, W1}, UP), march({R1, W0}, UP), march({R0, W1}, DOWN),
              march({R1, W0}, DOWN), march({R0}, UP)});
  rom[HB_ALG_MARCHC] =
      finish({march({W0}, UP), march({R0, W1}, UP), march({R1, W0}, UP), march({R0}, UP),
              march({R0, W1}, DOWN), march({R1, W0}, DOWN), march({R0}, UP)});
  rom[HB_ALG_MARCHA] = finish({march({W0}, UP), march({R0, W1, W0, W1}, UP),
                               march({R1, W0, W1}, UP), march({R1, W0, W1, W0}, DOWN),
                               march({R0, W1, W0}, DOWN)});
  rom[HB_ALG_MARCHB] = finish({march({W0}, UP), march({R0, W1, R1, W0, R0, W1}, UP),
                               march({R1, W0, W1}, UP), march({R1, W0, W1, W0}, DOWN),
                               march({R0, W1, W0}, DOWN)});
  rom[HB_ALG_PROC1] = finish({march({W0}, UP), march({R0, W1}, UP), march({R1, W0}, UP),
                              march({R0, W1}, UP), march({R1, W0}, UP), march({R0}, UP),
                              march({R0, W1, W0}, UP), march({R0}, UP), march({W1}, UP),
                              march({R1, W0, W1}, UP), march({R1}, UP)});
  rom[HB_ALG_PROC2] = npsf_program();
  rom[HB_ALG_DISTURB] = disturb_program();
  rom[HB_ALG_TWOPORT] = twoport_program();
  return rom;
}

}  // namespace

// Element format

bool hb_op::reads() const {
  return kind != hb_op_kind::write && (kind != hb_op_kind::pair || form == 0 || partner);
}

uint32_t hb_op::read_addr() const {
  return kind == hb_op_kind::pair && form == 1 ? partner_addr : addr;
}

hb_word hb_op::expected() const {
  return kind == hb_op_kind::pair && form == 1 ? partner_data : data;
}

bool hb_op::writes() const {
  return kind == hb_op_kind::write || (kind == hb_op_kind::pair && (form == 1 || partner));
}

uint32_t hb_op::write_addr() const {
  return kind == hb_op_kind::pair && form == 0 ? partner_addr : addr;
}

hb_word hb_op::write_data() const {
  return kind == hb_op_kind::pair && form == 0 ? partner_data : data;
}

hb_element hb_element::decode(uint64_t value) {
  hb_element element;
  for (int k = 0; k < 8; ++k) {
    element.op_kind[k] = static_cast<int>(field(value, 3 * k + 1, 2));
    element.op_inv[k] = static_cast<int>(field(value, 3 * k, 1));
  }
  element.nops = static_cast<int>(field(value, 24, 3)) + 1;
  element.dir = static_cast<int>(field(value, 27, 1));
  element.order = static_cast<int>(field(value, 28, 1));
  element.amode = static_cast<int>(field(value, 29, 2));
  element.end = static_cast<int>(field(value, 31, 1));
  element.bg = static_cast<int>(field(value, 32, 4));
  element.isel = static_cast<int>(field(value, 36, 1));
  element.loop = static_cast<int>(field(value, 37, 1));
  element.lvl = static_cast<int>(field(value, 38, 1));
  element.lstart = static_cast<int>(field(value, 39, 6));
  element.lcount = static_cast<int>(field(value, 45, 4));
  element.pause = static_cast<int>(field(value, 49, 4));
  element.hammer = static_cast<int>(field(value, 53, 4));
  element.prow = static_cast<int>(field(value, 57, 2));
  element.pcol = static_cast<int>(field(value, 59, 1));
  element.ppol = static_cast<int>(field(value, 60, 1));
  element.spol = static_cast<int>(field(value, 61, 1));
  element.reserved = static_cast<int>(field(value, 62, 1));
  element.parity = static_cast<int>(field(value, 63, 1));
  return element;
}

uint64_t hb_element::encode() const {
  uint64_t value = 0;
  for (int k = 0; k < 8; ++k) {
    value |= static_cast<uint64_t>(op_kind[k] & 3) << (3 * k + 1);
    value |= static_cast<uint64_t>(op_inv[k] & 1) << (3 * k);
  }
  value |= static_cast<uint64_t>((nops - 1) & 7) << 24;
  value |= static_cast<uint64_t>(dir & 1) << 27;
  value |= static_cast<uint64_t>(order & 1) << 28;
  value |= static_cast<uint64_t>(amode & 3) << 29;
  value |= static_cast<uint64_t>(end & 1) << 31;
  value |= static_cast<uint64_t>(bg & 15) << 32;
  value |= static_cast<uint64_t>(isel & 1) << 36;
  value |= static_cast<uint64_t>(loop & 1) << 37;
  value |= static_cast<uint64_t>(lvl & 1) << 38;
  value |= static_cast<uint64_t>(lstart & 63) << 39;
  value |= static_cast<uint64_t>(lcount & 15) << 45;
  value |= static_cast<uint64_t>(pause & 15) << 49;
  value |= static_cast<uint64_t>(hammer & 15) << 53;
  value |= static_cast<uint64_t>(prow & 3) << 57;
  value |= static_cast<uint64_t>(pcol & 1) << 59;
  value |= static_cast<uint64_t>(ppol & 1) << 60;
  value |= static_cast<uint64_t>(spol & 1) << 61;
  value |= static_cast<uint64_t>(reserved & 1) << 62;
  if (__builtin_popcountll(value) & 1) value |= 1ull << 63;
  return value;
}

const char* hb_element_error_name(hb_element_error error) {
  switch (error) {
    case hb_element_error::none:
      return "none";
    case hb_element_error::parity:
      return "parity";
    case hb_element_error::amode:
      return "reserved address mode";
    case hb_element_error::background:
      return "reserved background";
    case hb_element_error::pair_row:
      return "reserved pair row offset";
    case hb_element_error::reserved_bits:
      return "reserved bits set";
    case hb_element_error::pair_background:
      return "pair on a neighborhood pattern background";
    case hb_element_error::loop_start:
      return "loop start above the element";
    case hb_element_error::past_end:
      return "program runs past the last element";
  }
  return "unknown";
}

// Neighborhood patterns

int hb_npsf_code(int row, int col, int set) {
  int x = (col - 3 * row - set) % 8;
  return x < 0 ? x + 8 : x;
}

int hb_npsf_role_of(int row, int col, int set) {
  int x = hb_npsf_code(row, col, set);
  return (x & 1) ? HB_NPSF_BASE : x / 2;
}

int hb_npsf_pattern(uint32_t iteration) {
  int step = static_cast<int>(iteration % 16);
  return step ^ (step >> 1);
}

int hb_npsf_value(int row, int col, int set, uint32_t iteration, int base_value) {
  int role = hb_npsf_role_of(row, col, set);
  if (role == HB_NPSF_BASE) return base_value & 1;
  return (hb_npsf_pattern(iteration) >> (3 - role)) & 1;
}

// Construction, program store and parameter table

hb_ref_model::hb_ref_model(const hb_build_cfg& build, const hb_mem_cfg* mems, int count)
    : build_(build), mems_(mems, mems + count) {
  reset();
  build_tables();
}

hb_ref_model::hb_ref_model(const hb_build_cfg& build, const std::vector<hb_mem_cfg>& mems)
    : build_(build), mems_(mems) {
  reset();
  build_tables();
}

// Twist and odd-bitline masks per row class (row mod 4) and column position
void hb_ref_model::build_tables() {
  twist_words_.assign(mems_.size(), std::vector<hb_word>());
  odd_words_.assign(mems_.size(), std::vector<hb_word>());
  for (size_t m = 0; m < mems_.size(); ++m) {
    const hb_mem_cfg& cfg = mems_[m];
    for (int row = 0; row < 4; ++row) {
      for (int c = 0; c < cfg.cmux; ++c) {
        hb_word twist;
        for (int b = 0; b < cfg.width; ++b) twist.set_bit(b, hb_twist(cfg, row, hb_bitline(cfg, b, c)) != 0);
        twist_words_[m].push_back(twist);
      }
    }
    for (int c = 0; c < cfg.cmux; ++c) {
      hb_word odd;
      for (int b = 0; b < cfg.width; ++b) odd.set_bit(b, hb_bitline(cfg, b, c) & 1);
      odd_words_[m].push_back(odd);
    }
  }
}

void hb_ref_model::reset() {
  std::fill(prog_, prog_ + HB_PROG_DEPTH, 0);
  std::fill(param_, param_ + HB_PARAM_DEPTH, 0);
  param_[1] = 16;
  param_[2] = 1024;
}

void hb_ref_model::prog_write(int element, uint64_t value) { prog_[element & 63] = value; }

void hb_ref_model::prog_write_word(int element, int word, uint32_t value) {
  uint64_t& entry = prog_[element & 63];
  if (word == 0)
    entry = (entry & 0xFFFFFFFF00000000ull) | value;
  else
    entry = (entry & 0x00000000FFFFFFFFull) | (static_cast<uint64_t>(value) << 32);
}

uint64_t hb_ref_model::prog_read(int element) const { return prog_[element & 63]; }

bool hb_ref_model::param_write(int entry, uint32_t value) {
  if (entry <= 0 || entry >= HB_PARAM_DEPTH) return false;
  param_[entry] = value;
  return true;
}

uint32_t hb_ref_model::param_read(int entry) const {
  return entry >= 0 && entry < HB_PARAM_DEPTH ? param_[entry] : 0;
}

const std::vector<uint64_t>& hb_ref_model::builtin(int alg) {
  static const std::vector<std::vector<uint64_t>> rom = make_rom();
  return rom[alg & 31];
}

std::vector<uint64_t> hb_ref_model::procedure_2_four_op() {
  std::vector<uint64_t> program = builtin(HB_ALG_PROC2);
  for (int e : {2, 4}) {
    hb_element element = hb_element::decode(program[e]);
    element.nops = 4;
    element.op_kind[4] = 0;
    element.op_inv[4] = 0;
    program[e] = element.encode();
  }
  return program;
}

bool hb_ref_model::runnable(int alg) { return alg == HB_ALG_USER || !builtin(alg).empty(); }

bool hb_ref_model::parity_ok(uint64_t value) { return (__builtin_popcountll(value) & 1) == 0; }

hb_element_error hb_ref_model::check(uint64_t value, int index) {
  if (!parity_ok(value)) return hb_element_error::parity;
  hb_element element = hb_element::decode(value);
  if (element.amode == 3) return hb_element_error::amode;
  if (element.bg > 6) return hb_element_error::background;
  if (element.prow == 3) return hb_element_error::pair_row;
  if (element.reserved != 0) return hb_element_error::reserved_bits;
  if (element.bg == 5 || element.bg == 6)
    for (int k = 0; k < element.nops; ++k)
      if (element.op_kind[k] == static_cast<int>(hb_op_kind::pair))
        return hb_element_error::pair_background;
  if (element.loop && element.lstart > index) return hb_element_error::loop_start;
  return hb_element_error::none;
}

uint64_t hb_ref_model::fetch(int alg, int index) const {
  if (alg == HB_ALG_USER) return prog_[index & 63];
  return builtin(alg).at(static_cast<size_t>(index));
}

// Sequencing

hb_bounds hb_ref_model::bounds(const std::vector<int>& mems) const {
  hb_bounds result;
  for (int m : mems) {
    result.rows = std::max(result.rows, mems_[m].rows);
    result.wbg = std::max(result.wbg, mems_[m].wbg);
  }
  return result;
}

hb_bounds hb_ref_model::bounds(int mem) const { return bounds(std::vector<int>{mem}); }

hb_element_error hb_ref_model::schedule(int alg, int ustart, const hb_bounds& session,
                                        std::vector<hb_step>& steps, int& error_element) const {
  steps.clear();
  error_element = 0;
  int last = alg == HB_ALG_USER ? HB_PROG_DEPTH - 1 : static_cast<int>(builtin(alg).size()) - 1;
  int pc = alg == HB_ALG_USER ? (ustart & 63) : 0;
  uint32_t iter[2] = {0, 0};
  int bound[2] = {HB_BOUND_NONE, HB_BOUND_NONE};

  while (steps.size() < HB_STEP_LIMIT) {
    uint64_t value = fetch(alg, pc);
    hb_element_error error = check(value, pc);
    if (error != hb_element_error::none) {
      error_element = pc;
      return error;
    }

    hb_element element = hb_element::decode(value);
    if (pc == last && !element.end) {
      error_element = pc;
      return hb_element_error::past_end;
    }

    hb_step step;
    step.element = pc;
    step.value = value;
    step.iteration = iter[element.isel];
    step.loop_iter[0] = iter[0];
    step.loop_iter[1] = iter[1];
    step.loop_bound[0] = bound[0];
    step.loop_bound[1] = bound[1];
    step.pause = param_[element.pause];
    step.hammer = std::max<uint32_t>(1, param_[element.hammer] & 0xFFFF);
    steps.push_back(step);

    // Loop closing, END takes effect once the loop falls through
    if (element.loop) {
      uint64_t count;
      int kind = HB_BOUND_NONE;
      if (element.lcount == 14) {
        count = static_cast<uint64_t>(session.rows);
        kind = HB_BOUND_ROWS;
      } else if (element.lcount == 15) {
        count = static_cast<uint64_t>(session.wbg);
        kind = HB_BOUND_WBG;
      } else {
        count = param_[element.lcount];
      }
      if (iter[element.lvl] + 1ull < count) {
        ++iter[element.lvl];
        bound[element.lvl] = kind;
        pc = element.lstart;
        continue;
      }
      iter[element.lvl] = 0;
      bound[element.lvl] = HB_BOUND_NONE;
    }
    if (element.end) return hb_element_error::none;
    if (pc == last) {
      error_element = pc;
      return hb_element_error::past_end;
    }
    ++pc;
  }
  error_element = pc;
  return hb_element_error::past_end;
}

// Op streams

hb_word hb_ref_model::data_word(int mem, int bg, int row, int position, uint32_t iteration,
                                bool inverted) const {
  const hb_mem_cfg& cfg = mems_[mem];
  hb_word ones = hb_word::ones(cfg.width);
  const hb_word& odd = odd_words_[mem][position];
  hb_word value;
  switch (bg) {
    case 1:
      value = (row & 1) ? ~odd : odd;
      break;
    case 2:
      value = (row & 1) ? ones : hb_word();
      break;
    case 3:
      value = odd;
      break;
    case 4:
      if (iteration > 0 && iteration <= 31)
        for (int b = 0; b < cfg.width; ++b) value.set_bit(b, (b >> (iteration - 1)) & 1);
      break;
    case 5:
    case 6:
      // inv sets the base cells and leaves the neighbor pattern alone
      for (int b = 0; b < cfg.width; ++b)
        value.set_bit(b, hb_npsf_value(row, hb_bitline(cfg, b, position), bg - 5, iteration,
                                       inverted ? 1 : 0) != 0);
      inverted = false;
      break;
    default:
      break;
  }
  if (inverted) value = ~value;
  return (value ^ twist_words_[mem][(row & 3) * cfg.cmux + position]) & ones;
}

bool hb_ref_model::excluded(int mem, const hb_step& step) const {
  const hb_mem_cfg& cfg = mems_[mem];
  for (int level = 0; level < 2; ++level) {
    if (step.loop_bound[level] == HB_BOUND_ROWS &&
        static_cast<uint32_t>(cfg.rows) <= step.loop_iter[level])
      return true;
    if (step.loop_bound[level] == HB_BOUND_WBG &&
        static_cast<uint32_t>(cfg.wbg) <= step.loop_iter[level])
      return true;
  }
  return false;
}

namespace {

// Physical (row, position) sequence of one element on one memory
void address_sequence(const hb_mem_cfg& cfg, const hb_element& element, uint32_t target,
                      std::vector<std::pair<int, int>>& sequence) {
  sequence.clear();
  if (element.amode == 0) {
    if (element.order == 0) {
      for (int r = 0; r < cfg.rows; ++r)
        for (int c = 0; c < cfg.cmux; ++c) sequence.push_back({r, c});
    } else {
      for (int c = 0; c < cfg.cmux; ++c)
        for (int r = 0; r < cfg.rows; ++r) sequence.push_back({r, c});
    }
  } else if (static_cast<uint32_t>(cfg.rows) > target) {
    int t = static_cast<int>(target);
    std::vector<int> wordlines;
    if (element.amode == 1) {
      wordlines.push_back(t);
    } else {
      if (t >= 1) wordlines.push_back(t - 1);
      if (t + 1 < cfg.rows) wordlines.push_back(t + 1);
    }
    for (int r : wordlines)
      for (int c = 0; c < cfg.cmux; ++c) sequence.push_back({r, c});
  }
  if (element.dir == 1) std::reverse(sequence.begin(), sequence.end());
}

}  // namespace

bool hb_ref_model::partner(int mem, const hb_element& element, int row, int position,
                           int& partner_row, int& partner_position) const {
  const hb_mem_cfg& cfg = mems_[mem];
  partner_row = row + element.prow;
  partner_position = (position + element.pcol) % cfg.cmux;
  if (cfg.ports != 2 || partner_row >= cfg.rows) return false;
  return partner_row != row || partner_position != position;
}

void hb_ref_model::expand(int mem, const hb_step& step, int step_index,
                          const std::function<void(const hb_op&)>& visit) const {
  if (excluded(mem, step)) return;
  const hb_mem_cfg& cfg = mems_[mem];
  hb_element element = hb_element::decode(step.value);
  std::vector<std::pair<int, int>> sequence;
  address_sequence(cfg, element, step.iteration, sequence);
  bool pairs = false;
  for (int k = 0; k < element.nops; ++k)
    pairs = pairs || element.op_kind[k] == static_cast<int>(hb_op_kind::pair);

  hb_op op;
  op.step = step_index;
  op.element = step.element;
  op.iteration = step.iteration;
  for (const auto& address : sequence) {
    op.row = address.first;
    op.position = address.second;
    op.addr = hb_scramble(cfg, (static_cast<uint32_t>(op.row) << cfg.caw) |
                                   static_cast<uint32_t>(op.position));
    hb_word data[2] = {data_word(mem, element.bg, op.row, op.position, step.iteration, false),
                       data_word(mem, element.bg, op.row, op.position, step.iteration, true)};
    hb_word primary;
    hb_word secondary;
    op.partner = false;
    if (pairs) {
      primary = data[element.ppol];
      op.partner = partner(mem, element, op.row, op.position, op.partner_row, op.partner_position);
      if (op.partner) {
        op.partner_addr = hb_scramble(cfg, (static_cast<uint32_t>(op.partner_row) << cfg.caw) |
                                               static_cast<uint32_t>(op.partner_position));
        secondary = data_word(mem, element.bg, op.partner_row, op.partner_position,
                              step.iteration, element.spol != 0);
      }
    }
    for (uint32_t pass = 0; pass < step.hammer; ++pass) {
      op.pass = pass;
      for (int k = 0; k < element.nops; ++k) {
        op.kind = static_cast<hb_op_kind>(element.op_kind[k]);
        op.op_index = k;
        if (op.kind == hb_op_kind::pair) {
          op.form = element.op_inv[k];
          op.data = primary;
          op.partner_data = secondary;
        } else {
          op.form = 0;
          op.data = data[element.op_inv[k]];
          op.partner_data = hb_word();
        }
        visit(op);
      }
    }
  }
}

hb_element_error hb_ref_model::for_each_op(int mem, int alg, int ustart,
                                           const hb_bounds& session,
                                           const std::function<void(const hb_op&)>& visit) const {
  std::vector<hb_step> steps;
  int error_element;
  hb_element_error error = schedule(alg, ustart, session, steps, error_element);
  for (size_t s = 0; s < steps.size(); ++s) expand(mem, steps[s], static_cast<int>(s), visit);
  return error;
}

std::vector<hb_op> hb_ref_model::op_stream(int mem, int alg, int ustart) const {
  return op_stream(mem, alg, ustart, bounds(mem));
}

std::vector<hb_op> hb_ref_model::op_stream(int mem, int alg, int ustart,
                                           const hb_bounds& session) const {
  std::vector<hb_op> ops;
  for_each_op(mem, alg, ustart, session, [&ops](const hb_op& op) { ops.push_back(op); });
  return ops;
}

// Execution

bool hb_ref_model::execute(int mem, const hb_op& op, hb_mem_model& memory, hb_fail& fail) const {
  const hb_mem_cfg& cfg = mems_[mem];
  hb_word ones = hb_word::ones(cfg.width);
  hb_word actual;
  hb_word expected = op.data;
  uint32_t read_addr = op.addr;
  int row = static_cast<int>(op.addr >> cfg.caw);
  switch (op.kind) {
    case hb_op_kind::write:
      memory.write(op.addr, op.data);
      memory.tick(1);
      return false;
    case hb_op_kind::read:
      actual = memory.read(op.addr);
      memory.tick(1);
      break;
    case hb_op_kind::rwc:
      actual = memory.read(op.addr);
      memory.tick(static_cast<uint64_t>(cfg.rlat));
      memory.write(op.addr, ~actual & ones);
      memory.tick(1);
      break;
    case hb_op_kind::pair:
      if (op.form == 0) {
        memory.cycle(true, op.addr, actual, op.partner, op.partner_addr, op.partner_data);
        if (op.partner) row = static_cast<int>(op.partner_addr >> cfg.caw);
      } else {
        memory.cycle(op.partner, op.partner_addr, actual, true, op.addr, op.data);
        memory.tick(1);
        if (!op.partner) return false;
        expected = op.partner_data;
        read_addr = op.partner_addr;
        break;
      }
      memory.tick(1);
      break;
  }

  hb_word bits = (actual ^ expected) & ones;
  if (!bits.any()) return false;
  fail = hb_fail();
  fail.mem = mem;
  fail.element = op.element;
  fail.iteration = op.iteration;
  fail.op_index = op.op_index;
  fail.addr = read_addr;
  fail.expected = expected;
  fail.actual = actual;
  fail.bits = bits;
  fail.pair_read = op.kind == hb_op_kind::pair && cfg.ports == 2;
  fail.row = row;
  return true;
}

// Issue slots

int hb_ref_model::op_slots(int mem, hb_op_kind kind) const {
  return kind == hb_op_kind::rwc ? mems_[mem].rlat + 1 : 1;
}

uint64_t hb_ref_model::step_slots(int mem, const hb_step& step) const {
  if (excluded(mem, step)) return 0;
  hb_element element = hb_element::decode(step.value);
  std::vector<std::pair<int, int>> sequence;
  address_sequence(mems_[mem], element, step.iteration, sequence);
  uint64_t per_address = 0;
  for (int k = 0; k < element.nops; ++k)
    per_address += static_cast<uint64_t>(op_slots(mem, static_cast<hb_op_kind>(element.op_kind[k])));
  return per_address * step.hammer * sequence.size();
}

std::vector<uint64_t> hb_ref_model::element_slots(int mem, int alg, int ustart,
                                                  const hb_bounds& session) const {
  std::vector<hb_step> steps;
  int error_element;
  schedule(alg, ustart, session, steps, error_element);
  std::vector<uint64_t> slots;
  for (const hb_step& step : steps) slots.push_back(step_slots(mem, step));
  return slots;
}

// Manufacturing run

hb_run_cfg hb_ref_model::default_run_cfg() const {
  hb_run_cfg cfg;
  cfg.group_en = build_.ngrp >= 32 ? 0xFFFFFFFFu : ((1u << build_.ngrp) - 1);
  cfg.mem_en = build_.nmem >= 32 ? 0xFFFFFFFFu : ((1u << build_.nmem) - 1);
  return cfg;
}

std::vector<std::vector<int>> hb_ref_model::sessions(const hb_run_cfg& run_cfg,
                                                     uint32_t& skip) const {
  std::vector<std::vector<int>> list;
  skip = 0;
  for (int group = 0; group < build_.ngrp; ++group) {
    if (!((run_cfg.group_en >> group) & 1)) continue;
    std::vector<int> session;
    uint32_t weight = 0;
    for (int m = 0; m < memories(); ++m) {
      if (mems_[m].group != group || !((run_cfg.mem_en >> m) & 1)) continue;
      uint32_t own = static_cast<uint32_t>(mems_[m].weight);
      if (own > (run_cfg.budget & 0xFFFF)) {
        skip |= 1u << m;
        continue;
      }
      if (run_cfg.log_en || weight + own > (run_cfg.budget & 0xFFFF)) {
        if (!session.empty()) list.push_back(session);
        session.clear();
        weight = 0;
      }
      session.push_back(m);
      weight += own;
    }
    if (!session.empty()) list.push_back(session);
  }
  return list;
}

hb_run_result hb_ref_model::run(const hb_run_cfg& run_cfg,
                                const std::vector<hb_mem_model*>& memories) const {
  hb_run_result result;
  result.mems.assign(mems_.size(), hb_mem_result());
  int alg = run_cfg.alg & 31;
  if (!runnable(alg)) {
    result.refused = true;
    return result;
  }

  // Sessions and budget skips
  result.sessions = sessions(run_cfg, result.mem_skip);
  if (result.mem_skip) result.err |= 1u << HB_ERR_BUDGET;
  for (int m = 0; m < static_cast<int>(mems_.size()); ++m)
    result.mems[m].skip = (result.mem_skip >> m) & 1;

  uint64_t sequence = 0;
  for (size_t s = 0; s < result.sessions.size(); ++s) {
    const std::vector<int>& session = result.sessions[s];
    for (int m : session) {
      if (m >= static_cast<int>(memories.size()) || memories[m] == nullptr)
        throw std::invalid_argument("hb_ref_model::run: no memory model for a tested memory");
      result.mems[m].tested = true;
      result.mems[m].session = static_cast<int>(s);
    }

    std::vector<hb_step> steps;
    int error_element = 0;
    hb_element_error error = schedule(alg, run_cfg.ustart, bounds(session), steps, error_element);

    for (size_t k = 0; k < steps.size(); ++k) {
      const hb_step& step = steps[k];
      if (step.pause)
        for (int m : session) memories[m]->tick(step.pause);

      // Lanes run the element side by side and meet at the barrier
      uint64_t longest = 0;
      std::vector<uint64_t> used(session.size(), 0);
      for (size_t n = 0; n < session.size(); ++n) {
        int m = session[n];
        hb_mem_model& memory = *memories[m];
        hb_mem_result& stats = result.mems[m];
        uint64_t slots = 0;
        expand(m, step, static_cast<int>(k), [&](const hb_op& op) {
          ++stats.ops;
          slots += static_cast<uint64_t>(op_slots(m, op.kind));
          hb_fail fail;
          if (!execute(m, op, memory, fail)) return;
          stats.fail = true;
          if (stats.count < HB_FAIL_COUNT_MAX) ++stats.count;
          if (stats.fails.size() < run_cfg.max_fails) {
            fail.sequence = sequence;
            stats.fails.push_back(fail);
          }
          ++sequence;
        });
        used[n] = slots;
        stats.slots += slots;
        longest = std::max(longest, slots);
      }
      for (size_t n = 0; n < session.size(); ++n)
        memories[session[n]]->tick(longest - used[n] + run_cfg.element_gap);
      result.elem = step.element;
    }

    if (error == hb_element_error::past_end && steps.size() >= HB_STEP_LIMIT) {
      result.unmodeled = true;
      result.note = "loop counts beyond the model's step limit";
    }
    if (error != hb_element_error::none) {
      result.err |= 1u << HB_ERR_PROG;
      result.prog_error = error;
      result.elem = error_element;
      break;
    }
    for (int m : session) {
      result.mems[m].done = true;
      result.mem_done |= 1u << m;
    }
  }

  for (int m = 0; m < static_cast<int>(mems_.size()); ++m)
    if (result.mems[m].fail) result.mem_fail |= 1u << m;
  result.done = true;
  result.pass = result.mem_fail == 0 && result.err == 0;
  return result;
}
