// Self-test of the reference model and the faulty memory model.
#include <cstdio>
#include <cstring>
#include <map>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "hb_cfg_large.h"
#include "hb_cfg_large8.h"
#include "hb_cfg_small.h"
#include "hb_mem_model.h"
#include "hb_npsf_observer.h"
#include "hb_ref_model.h"
#include "hb_repair_model.h"
#include "hb_safe_model.h"

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const std::string& name) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", name.c_str());
  }
}

struct build_entry {
  const char* name;
  hb_build_cfg build;
  std::vector<hb_mem_cfg> mems;
};

template <size_t N>
std::vector<hb_mem_cfg> table(const hb_mem_cfg (&mems)[N]) {
  return std::vector<hb_mem_cfg>(mems, mems + N);
}

std::vector<build_entry> builds() {
  return {
      {"large", hb_cfg_large::build, table(hb_cfg_large::mems)},
      {"small", hb_cfg_small::build, table(hb_cfg_small::mems)},
      {"large8", hb_cfg_large8::build, table(hb_cfg_large8::mems)},
  };
}

// Equal rows but for the power group, which a run of one memory does not use
bool same_row(const hb_mem_cfg& a, const hb_mem_cfg& b) {
  hb_mem_cfg copy = a;
  copy.group = b.group;
  return std::memcmp(&copy, &b, sizeof copy) == 0;
}

std::string where(const build_entry& entry, int mem) {
  return std::string(entry.name) + " mem " + std::to_string(mem);
}

hb_run_cfg single(const hb_ref_model& model, int mem, int alg) {
  hb_run_cfg cfg = model.default_run_cfg();
  cfg.alg = alg;
  cfg.mem_en = 1u << mem;
  cfg.max_fails = 16;
  return cfg;
}

bool detects(const hb_ref_model& model, int mem, int alg, hb_mem_model& memory,
             const hb_fault& fault, uint64_t seed, bool zero_fill = false) {
  memory.clear_faults();
  if (zero_fill)
    memory.fill(0);
  else
    memory.randomize(seed);
  memory.inject(fault);
  std::vector<hb_mem_model*> memories(model.memories(), nullptr);
  memories[mem] = &memory;
  hb_run_result result = model.run(single(model, mem, alg), memories);
  return result.mems[mem].fail;
}

uint64_t element(std::initializer_list<int> ops, int dir = 0) {
  hb_element value;
  int k = 0;
  for (int code : ops) {
    value.op_kind[k] = code >> 1;
    value.op_inv[k] = code & 1;
    ++k;
  }
  value.nops = k;
  value.dir = dir;
  return value.encode();
}

uint64_t with(uint64_t value, void (*edit)(hb_element&)) {
  hb_element decoded = hb_element::decode(value);
  edit(decoded);
  return decoded.encode();
}

}  // namespace

// Scramble and mapping

static void test_mapping() {
  for (const build_entry& entry : builds()) {
    for (int m = 0; m < static_cast<int>(entry.mems.size()); ++m) {
      const hb_mem_cfg& cfg = entry.mems[m];
      std::vector<uint8_t> hit(cfg.depth, 0);
      bool in_range = true;
      bool inverse = true;
      for (uint32_t physical = 0; physical < static_cast<uint32_t>(cfg.depth); ++physical) {
        uint32_t pin = hb_scramble(cfg, physical);
        if (pin >= static_cast<uint32_t>(cfg.depth)) {
          in_range = false;
          continue;
        }
        hit[pin]++;
        if (hb_unscramble(cfg, pin) != physical) inverse = false;
      }
      bool once = true;
      for (uint8_t count : hit) once = once && count == 1;
      check(in_range && once && inverse, "scramble is a bijection on " + where(entry, m));

      std::set<int> columns;
      for (int b = 0; b < cfg.width; ++b)
        for (int c = 0; c < cfg.cmux; ++c) columns.insert(hb_bitline(cfg, b, c));
      check(static_cast<int>(columns.size()) == cfg.width * cfg.cmux &&
                *columns.rbegin() == cfg.width * cfg.cmux - 1,
            "layout covers every bitline on " + where(entry, m));
    }
  }

  // Large memory 3: perm {1,0,7,6,5,4,3,2}, pin bit 2 inverted, twist 2
  const hb_mem_cfg& cfg = hb_cfg_large::mems[3];
  check(hb_scramble(cfg, 0) == 0x04 && hb_scramble(cfg, 1) == 0x06 && hb_scramble(cfg, 2) == 0x05 &&
            hb_scramble(cfg, 3) == 0x07 && hb_scramble(cfg, 4) == 0x84 &&
            hb_scramble(cfg, 255) == 0xFB,
        "hand-computed scramble of large mem 3");
  check(hb_twist(cfg, 2, 1) == 1 && hb_twist(cfg, 1, 1) == 0 && hb_twist(cfg, 2, 2) == 0,
        "twist rule 2");

  // Large memory 2 uses layout 1 with cmux 8
  const hb_mem_cfg& odd = hb_cfg_large::mems[2];
  check(hb_bitline(odd, 0, 3) == 3 && hb_bitline(odd, 1, 0) == 15 && hb_bitline(odd, 1, 7) == 8,
        "layout rule 1");
}

// Built-in programs

static void test_builtins() {
  const std::map<int, int> ops_per_address = {
      {HB_ALG_MATS, 4},   {HB_ALG_MATSP, 5},  {HB_ALG_MATSPP, 6}, {HB_ALG_MARCHX, 6},
      {HB_ALG_MARCHCM, 10}, {HB_ALG_MARCHC, 11}, {HB_ALG_MARCHA, 15}, {HB_ALG_MARCHB, 17},
      {HB_ALG_PROC1, 19}, {HB_ALG_PROC2, 193}, {HB_ALG_TWOPORT, 16}};
  const std::map<int, int> element_count = {
      {HB_ALG_MATS, 3},   {HB_ALG_MATSP, 3},  {HB_ALG_MATSPP, 3}, {HB_ALG_MARCHX, 4},
      {HB_ALG_MARCHCM, 6}, {HB_ALG_MARCHC, 7}, {HB_ALG_MARCHA, 5}, {HB_ALG_MARCHB, 5},
      {HB_ALG_PROC1, 11}, {HB_ALG_PROC2, 5}, {HB_ALG_DISTURB, 7}, {HB_ALG_TWOPORT, 6}};

  for (int alg = 0; alg < 32; ++alg) {
    const std::vector<uint64_t>& program = hb_ref_model::builtin(alg);
    bool expected = element_count.count(alg) != 0;
    check(expected == !program.empty(), "built-in " + std::to_string(alg) + " present as specified");
    if (program.empty()) continue;
    check(static_cast<int>(program.size()) == element_count.at(alg),
          "built-in " + std::to_string(alg) + " element count");

    bool parity = true;
    bool legal = true;
    bool flips = true;
    int ends = 0;
    for (size_t e = 0; e < program.size(); ++e) {
      parity = parity && hb_ref_model::parity_ok(program[e]);
      legal = legal && hb_ref_model::check(program[e], static_cast<int>(e)) == hb_element_error::none;
      for (int bit = 0; bit < 64; ++bit)
        flips = flips && !hb_ref_model::parity_ok(program[e] ^ (1ull << bit));
      hb_element decoded = hb_element::decode(program[e]);
      ends += decoded.end;
      check(decoded.encode() == program[e], "element round trip");
      bool npsf_bg = alg == HB_ALG_PROC2 && (decoded.bg == 5 || decoded.bg == 6);
      bool checkerboard = alg == HB_ALG_TWOPORT && decoded.bg == 1;
      check((decoded.bg == 0 || npsf_bg || checkerboard) && decoded.order == 0,
            "built-in " + std::to_string(alg) +
                " solid (neighborhood for ALG 9, checkerboard for ALG 12) and row-fast");
    }
    check(parity && legal, "built-in " + std::to_string(alg) + " parity and legality");
    check(flips, "built-in " + std::to_string(alg) + " single bit flips break parity");
    check(ends == 1 && hb_element::decode(program.back()).end == 1,
          "built-in " + std::to_string(alg) + " single END on the last element");
  }

  // Operation count per address on every memory of both builds
  for (const build_entry& entry : builds()) {
    hb_ref_model model(entry.build, entry.mems);
    for (const auto& item : ops_per_address) {
      bool all = true;
      for (int m = 0; m < model.memories(); ++m) {
        size_t count = model.op_stream(m, item.first).size();
        all = all && count == static_cast<size_t>(item.second) * entry.mems[m].depth;
      }
      check(all, std::string(entry.name) + " built-in " + std::to_string(item.first) + " is " +
                     std::to_string(item.second) + "N");
    }
  }

  // March C- in its element format, element 3 is down (r0, w1)
  hb_element third = hb_element::decode(hb_ref_model::builtin(HB_ALG_MARCHCM)[3]);
  check(third.dir == 1 && third.nops == 2 && third.op_kind[0] == 1 && third.op_inv[0] == 0 &&
            third.op_kind[1] == 0 && third.op_inv[1] == 1 && third.end == 0,
        "March C- element 3 fields");
  check(hb_ref_model::runnable(HB_ALG_PROC2) && !hb_ref_model::runnable(HB_ALG_TMARCHCM) &&
            hb_ref_model::runnable(HB_ALG_USER),
        "ALG 9 runs, ALG 11 refused, user programs accepted");
}

// March C- op stream order and data

static void test_march_stream() {
  const int element_ops[6] = {1, 2, 2, 2, 2, 1};
  const int element_dir[6] = {0, 0, 0, 1, 1, 0};
  const int element_codes[6][2] = {{0, -1}, {2, 1}, {3, 0}, {2, 1}, {3, 0}, {2, -1}};

  for (const build_entry& entry : builds()) {
    hb_ref_model model(entry.build, entry.mems);
    for (int m = 0; m < model.memories(); ++m) {
      const hb_mem_cfg& cfg = entry.mems[m];
      std::vector<hb_op> ops = model.op_stream(m, HB_ALG_MARCHCM);
      check(ops.size() == static_cast<size_t>(10 * cfg.depth), "March C- is 10N on " + where(entry, m));

      size_t at = 0;
      bool order = true;
      bool once = true;
      bool data = true;
      for (int e = 0; e < 6 && at < ops.size(); ++e) {
        std::vector<uint8_t> seen(cfg.depth, 0);
        for (int j = 0; j < cfg.depth; ++j) {
          int index = element_dir[e] ? cfg.depth - 1 - j : j;
          int row = index / cfg.cmux;
          int position = index % cfg.cmux;
          uint32_t pin = hb_scramble(cfg, static_cast<uint32_t>(index));
          for (int k = 0; k < element_ops[e]; ++k, ++at) {
            const hb_op& op = ops[at];
            order = order && op.element == e && op.op_index == k && op.addr == pin &&
                    op.row == row && op.position == position;
            int code = element_codes[e][k];
            bool inverted = code & 1;
            hb_word expected;
            for (int b = 0; b < cfg.width; ++b)
              expected.set_bit(b, inverted ^ (hb_twist(cfg, row, hb_bitline(cfg, b, position)) != 0));
            data = data && static_cast<int>(op.kind) == (code >> 1) && op.data == expected;
          }
          if (pin < static_cast<uint32_t>(cfg.depth)) seen[pin]++;
        }
        for (uint8_t count : seen) once = once && count == 1;
      }
      check(order, "March C- order on " + where(entry, m));
      check(once, "March C- visits each address once per element on " + where(entry, m));
      check(data, "March C- data and twist on " + where(entry, m));

      std::vector<uint64_t> slots = model.element_slots(m, HB_ALG_MARCHCM, 0, model.bounds(m));
      uint64_t n = static_cast<uint64_t>(cfg.depth);
      check(slots == std::vector<uint64_t>{n, 2 * n, 2 * n, 2 * n, 2 * n, n},
            "March C- issue slots on " + where(entry, m));
    }
  }

  // Hand-computed start of large mem 3 and small mem 0
  hb_ref_model large(hb_cfg_large::build, table(hb_cfg_large::mems));
  std::vector<hb_op> ops = large.op_stream(3, HB_ALG_MARCHCM);
  check(ops[0].addr == 0x04 && ops[1].addr == 0x06 && ops[2].addr == 0x05 && ops[3].addr == 0x07 &&
            ops[4].addr == 0x84,
        "large mem 3 first addresses 04 06 05 07 84");
  size_t down = 256 * 5;
  check(ops[down].addr == 0xFB && ops[down].kind == hb_op_kind::read && ops[down].element == 3,
        "large mem 3 element 3 starts at FB");
  // Row 2 position 1 has every bit on an odd bitline of a twisted row
  size_t row2 = 8 + 1;
  check(ops[row2].row == 2 && ops[row2].position == 1 && ops[row2].data == hb_word::ones(32),
        "large mem 3 w0 at row 2 position 1 drives all ones");

  hb_ref_model small(hb_cfg_small::build, table(hb_cfg_small::mems));
  std::vector<hb_op> first = small.op_stream(0, HB_ALG_MARCHCM);
  check(first[0].addr == 1 && first[0].data.lo == 0 && first[1].addr == 0 &&
            first[1].data.lo == 0xFFFFFFFFull,
        "small mem 0 twist 1 and inverted address bit 0");
}

// Sessions, budget and results

static void test_sessions() {
  hb_ref_model small(hb_cfg_small::build, table(hb_cfg_small::mems));
  hb_run_cfg cfg = small.default_run_cfg();
  uint32_t skip = 0;

  cfg.budget = 4;
  std::vector<std::vector<int>> expected = {{0}, {1, 2}, {3}, {4, 5}, {6, 7}};
  check(small.sessions(cfg, skip) == expected && skip == 0, "small build sessions at budget 4");

  cfg.budget = 3;
  expected = {{1, 2}, {3}, {4, 5}, {6, 7}};
  check(small.sessions(cfg, skip) == expected && skip == 1, "small build sessions at budget 3");

  cfg.budget = 0xFFFF;
  cfg.log_en = true;
  check(small.sessions(cfg, skip).size() == 8, "one memory per session with logging");

  // Large build: groups in order, memories of each group in index order
  hb_ref_model large(hb_cfg_large::build, table(hb_cfg_large::mems));
  hb_run_cfg all = large.default_run_cfg();
  std::vector<std::vector<int>> sessions = large.sessions(all, skip);
  bool grouped = sessions.size() == 4;
  for (size_t g = 0; g < sessions.size() && grouped; ++g)
    for (size_t k = 0; k < sessions[g].size(); ++k)
      grouped = grouped && hb_cfg_large::mems[sessions[g][k]].group == static_cast<int>(g) &&
                (k == 0 || sessions[g][k] > sessions[g][k - 1]);
  check(grouped, "large build default run is one session per group");

  // Fault-free run of the whole small build, and one with a budget skip
  std::vector<hb_mem_model> storage;
  for (const hb_mem_cfg& mem : hb_cfg_small::mems) storage.emplace_back(mem, 1, 0);
  std::vector<hb_mem_model*> memories;
  for (size_t m = 0; m < storage.size(); ++m) {
    storage[m].randomize(100 + m);
    memories.push_back(&storage[m]);
  }
  hb_run_result result = small.run(small.default_run_cfg(), memories);
  check(result.done && result.pass && result.err == 0 && result.mem_done == 0xFF &&
            result.mem_fail == 0,
        "fault-free small build passes March C-");

  hb_run_cfg budget = small.default_run_cfg();
  budget.budget = 3;
  result = small.run(budget, memories);
  check(result.done && !result.pass && result.err == (1u << HB_ERR_BUDGET) &&
            result.mem_skip == 1 && result.mem_done == 0xFE,
        "budget skip sets MEM_SKIP and ERR.BUDGET");

  hb_run_cfg refused = small.default_run_cfg();
  refused.alg = HB_ALG_TMARCHCM;
  check(small.run(refused, memories).refused, "ALG 11 refused");
}

// Program legality

static void test_program_errors() {
  hb_ref_model model(hb_cfg_small::build, table(hb_cfg_small::mems));
  hb_mem_model memory(hb_cfg_small::mems[1], 1, 0);
  std::vector<hb_mem_model*> memories(model.memories(), nullptr);
  memories[1] = &memory;
  hb_run_cfg cfg = single(model, 1, HB_ALG_USER);

  auto run_with = [&](uint64_t bad) {
    model.reset();
    model.prog_write(0, element({0}));
    model.prog_write(1, element({2, 1}));
    model.prog_write(2, bad);
    model.prog_write(3, with(element({2}), [](hb_element& e) { e.end = 1; }));
    memory.randomize(7);
    return model.run(cfg, memories);
  };

  hb_run_result good = run_with(element({3, 0}, 1));
  check(good.pass && good.mem_done == 2 && good.mems[1].ops == 6 * 64, "legal user program passes");

  struct bad_case {
    const char* name;
    uint64_t value;
    hb_element_error error;
  };
  uint64_t base = element({3, 0}, 1);
  std::vector<bad_case> cases = {
      {"parity", base ^ (1ull << 63), hb_element_error::parity},
      {"prow 3", with(base, [](hb_element& e) { e.prow = 3; }), hb_element_error::pair_row},
      {"pair on bg 5", with(base, [](hb_element& e) {
         e.op_kind[1] = 3;
         e.bg = 5;
       }),
       hb_element_error::pair_background},
      {"pair on bg 6", with(base, [](hb_element& e) {
         e.op_kind[0] = 3;
         e.op_inv[0] = 1;
         e.bg = 6;
       }),
       hb_element_error::pair_background},
      {"amode 3", with(base, [](hb_element& e) { e.amode = 3; }), hb_element_error::amode},
      {"bg 7", with(base, [](hb_element& e) { e.bg = 7; }), hb_element_error::background},
      {"reserved bits", with(base, [](hb_element& e) { e.reserved = 1; }),
       hb_element_error::reserved_bits},
      {"lstart above", with(base, [](hb_element& e) {
         e.loop = 1;
         e.lstart = 3;
       }),
       hb_element_error::loop_start},
  };
  for (const bad_case& item : cases) {
    hb_run_result result = run_with(item.value);
    check(result.done && !result.pass && result.err == (1u << HB_ERR_PROG) && result.elem == 2 &&
              result.prog_error == item.error && result.mem_done == 0 &&
              result.mems[1].ops == 3 * 64,
          std::string("program error ") + item.name);
  }

  // A pair past NOPS on a pattern background is legal
  hb_run_result spare_op = run_with(with(base, [](hb_element& e) {
    e.op_kind[5] = 3;
    e.bg = 5;
  }));
  check(spare_op.done && spare_op.err == 0, "pair past NOPS on BG 5 is ignored");
}

// Loops, bounds, hammer and address modes

static void test_loops() {
  hb_ref_model model(hb_cfg_large::build, table(hb_cfg_large::mems));

  // Word-oriented backgrounds looped to the session bound
  model.prog_write(0, with(element({0}), [](hb_element& e) { e.bg = 4; }));
  model.prog_write(1, with(element({2}), [](hb_element& e) {
                     e.bg = 4;
                     e.loop = 1;
                     e.lstart = 0;
                     e.lcount = 15;
                     e.end = 1;
                   }));
  hb_bounds session = model.bounds(std::vector<int>{0, 1});
  check(session.wbg == 8 && session.rows == 512, "session bounds of large mems 0 and 1");
  std::vector<hb_op> narrow = model.op_stream(0, HB_ALG_USER, 0, session);
  std::vector<hb_op> wide = model.op_stream(1, HB_ALG_USER, 0, session);
  check(narrow.size() == 4u * 2 * 64 && wide.size() == 8u * 2 * 8192,
        "per-memory background bound limits the loop");
  bool pattern = narrow[2 * 2 * 64].iteration == 2 && narrow[2 * 2 * 64].data.lo == 0xCC;
  check(pattern, "word-oriented background 2 on 8 bits is CC");

  // Disturb test on large mem 9, 4 rows of 16 words, PARAM[2] = 1024
  const hb_mem_cfg& tiny = hb_cfg_large::mems[9];
  std::vector<hb_op> disturb = model.op_stream(9, HB_ALG_DISTURB);
  check(disturb.size() == 64u * 3 + 4u * (16 + 16 * 1024 + 16) + 6u * 16, "disturb op count on 4 rows");
  std::vector<hb_op> shared = model.op_stream(9, HB_ALG_DISTURB, 0, hb_bounds{512, 8});
  check(shared.size() == disturb.size(), "rows bound ends the loop early for a small memory");

  // Neighbor element of wordline 2 visits rows 1 and 3
  std::vector<int> rows;
  for (const hb_op& op : disturb)
    if (op.element == 5 && op.iteration == 2 && (rows.empty() || rows.back() != op.row)) rows.push_back(op.row);
  check(rows == std::vector<int>{1, 3} && tiny.rows == 4, "NBR element visits t-1 then t+1");

  // Hammer count applies the list at each address before moving on
  std::vector<hb_op> hammer;
  for (const hb_op& op : disturb)
    if (op.element == 3 && op.iteration == 0) hammer.push_back(op);
  check(hammer.size() == 16u * 1024 && hammer[1023].addr == hammer[0].addr &&
            hammer[1024].addr != hammer[0].addr && hammer[1023].pass == 1023,
        "hammered read stays on one address");

  // RWC takes L+1 slots, writes the complement of what was read
  hb_ref_model user(hb_cfg_large::build, table(hb_cfg_large::mems));
  user.prog_write(0, element({0}));
  user.prog_write(1, element({4}));
  user.prog_write(2, with(element({3}), [](hb_element& e) { e.end = 1; }));
  std::vector<uint64_t> slots = user.element_slots(1, HB_ALG_USER, 0, user.bounds(1));
  check(slots == std::vector<uint64_t>{8192, 3 * 8192, 8192}, "RWC takes L+1 slots at L = 2");
  slots = user.element_slots(0, HB_ALG_USER, 0, user.bounds(0));
  check(slots == std::vector<uint64_t>{64, 2 * 64, 64}, "RWC takes L+1 slots at L = 1");

  hb_mem_model memory(hb_cfg_large::mems[0], 2, 2);
  std::vector<hb_mem_model*> memories(user.memories(), nullptr);
  memories[0] = &memory;
  memory.randomize(3);
  check(user.run(single(user, 0, HB_ALG_USER), memories).pass, "w0, rwc0, r1 passes");

  // Column-fast visits every wordline at one position first
  user.prog_write(0, with(element({0}), [](hb_element& e) {
                    e.order = 1;
                    e.end = 1;
                  }));
  std::vector<hb_op> column = user.op_stream(4, HB_ALG_USER);
  check(column[0].row == 0 && column[1].row == 1 && column[1].position == 0 &&
            column[256].row == 0 && column[256].position == 1,
        "column-fast order");
}

// Fault detection

static void test_detection() {
  for (const build_entry& entry : builds()) {
    if (std::string(entry.name) == "large8") continue;
    hb_ref_model model(entry.build, entry.mems);
    for (int m = 0; m < model.memories(); ++m) {
      const hb_mem_cfg& cfg = entry.mems[m];
      hb_mem_model memory(cfg, entry.build.spare_rows, entry.build.spare_cols);

      memory.clear_faults();
      memory.randomize(11 + m);
      std::vector<hb_mem_model*> memories(model.memories(), nullptr);
      memories[m] = &memory;
      hb_run_result clean = model.run(single(model, m, HB_ALG_MARCHCM), memories);
      check(clean.pass && clean.mem_done == (1u << m), "fault-free " + where(entry, m) + " passes");

      std::vector<hb_fault> faults = hb_fault_campaign(cfg, entry.build.spare_rows,
                                                       entry.build.spare_cols, "lantern");
      int tried = 0;
      int missed = 0;
      int coupling_missed = 0;
      int marchx_missed = 0;
      for (size_t f = 0; f < faults.size(); ++f) {
        const hb_fault& fault = faults[f];
        bool basic = fault.kind == hb_fault_kind::stuck_at || fault.kind == hb_fault_kind::transition ||
                     fault.kind == hb_fault_kind::decoder_no_access ||
                     fault.kind == hb_fault_kind::decoder_many_to_one ||
                     fault.kind == hb_fault_kind::decoder_one_to_many;
        bool coupling = fault.kind == hb_fault_kind::coupling_inversion ||
                        fault.kind == hb_fault_kind::coupling_idempotent;
        if (basic) {
          ++tried;
          if (!detects(model, m, HB_ALG_MARCHCM, memory, fault, 1000 + f)) {
            ++missed;
            std::printf("  March C- misses %s on %s\n", fault.label.c_str(), where(entry, m).c_str());
          }
        }
        if (coupling && !detects(model, m, HB_ALG_MARCHCM, memory, fault, 2000 + f)) {
          ++coupling_missed;
          std::printf("  March C- misses %s on %s\n", fault.label.c_str(), where(entry, m).c_str());
        }
        if (fault.kind == hb_fault_kind::coupling_inversion &&
            !detects(model, m, HB_ALG_MARCHX, memory, fault, 3000 + f)) {
          ++marchx_missed;
          std::printf("  March X misses %s on %s\n", fault.label.c_str(), where(entry, m).c_str());
        }
      }
      check(tried > 40 && missed == 0,
            "March C- detects every stuck-at, transition and decoder fault on " + where(entry, m));
      check(coupling_missed == 0, "March C- detects inter-word coupling faults on " + where(entry, m));
      check(marchx_missed == 0, "March X detects inversion coupling faults on " + where(entry, m));
    }
  }
}

// Table of detected classes, and a class that MATS misses

static void test_algorithm_table() {
  hb_ref_model model(hb_cfg_large::build, table(hb_cfg_large::mems));
  const int mems[3] = {0, 2, 7};
  for (int m : mems) {
    const hb_mem_cfg& cfg = hb_cfg_large::mems[m];
    hb_mem_model memory(cfg, 2, 2);
    std::vector<hb_fault> faults = hb_fault_campaign(cfg, 2, 2, "table");
    std::string name = "large mem " + std::to_string(m);

    int saf_missed[3] = {0, 0, 0};
    int tf_missed = 0;
    int adf_missed[2] = {0, 0};
    const int algs[3] = {HB_ALG_MATS, HB_ALG_MATSP, HB_ALG_MATSPP};
    for (size_t f = 0; f < faults.size(); ++f) {
      const hb_fault& fault = faults[f];
      if (fault.kind == hb_fault_kind::stuck_at)
        for (int a = 0; a < 3; ++a) saf_missed[a] += !detects(model, m, algs[a], memory, fault, f);
      if (fault.kind == hb_fault_kind::transition)
        tf_missed += !detects(model, m, HB_ALG_MATSPP, memory, fault, f);
      if (fault.kind == hb_fault_kind::decoder_no_access ||
          fault.kind == hb_fault_kind::decoder_many_to_one ||
          fault.kind == hb_fault_kind::decoder_one_to_many) {
        adf_missed[0] += !detects(model, m, HB_ALG_MATSP, memory, fault, f);
        adf_missed[1] += !detects(model, m, HB_ALG_MATSPP, memory, fault, f);
      }
    }
    check(saf_missed[0] == 0 && saf_missed[1] == 0 && saf_missed[2] == 0,
          "MATS, MATS+ and MATS++ detect stuck-at faults on " + name);
    check(tf_missed == 0, "MATS++ detects transition faults on " + name);
    check(adf_missed[0] == 0 && adf_missed[1] == 0,
          "MATS+ and MATS++ detect decoder faults on " + name);

    // Falling transition fault in a cell that starts at 0 is never exercised by MATS
    hb_fault falling;
    falling.kind = hb_fault_kind::transition;
    falling.victim = memory.cell_of(static_cast<uint32_t>(cfg.depth / 2), cfg.width - 1);
    falling.value = 0;
    check(!detects(model, m, HB_ALG_MATS, memory, falling, 0, true), "MATS misses a falling TF on " + name);
    check(detects(model, m, HB_ALG_MATSPP, memory, falling, 0, true), "MATS++ finds it on " + name);
    check(detects(model, m, HB_ALG_MARCHCM, memory, falling, 0, true), "March C- finds it on " + name);
  }
}

// Disturb, retention and pattern faults

static void test_other_faults() {
  hb_ref_model model(hb_cfg_large::build, table(hb_cfg_large::mems));
  const hb_mem_cfg& cfg = hb_cfg_large::mems[9];
  hb_mem_model memory(cfg, 2, 2);

  hb_fault disturb;
  disturb.kind = hb_fault_kind::disturb;
  disturb.victim = {2, 5};
  disturb.aggressor = {1, 0};
  disturb.count = 1000;
  disturb.value = 0;
  check(!detects(model, 9, HB_ALG_MARCHCM, memory, disturb, 5), "March C- misses a 1000-activation disturb");
  check(detects(model, 9, HB_ALG_DISTURB, memory, disturb, 5), "disturb test finds it");

  hb_fault retention;
  retention.kind = hb_fault_kind::retention;
  retention.victim = {3, 7};
  retention.value = 1;
  retention.count = 5000;
  check(!detects(model, 9, HB_ALG_MARCHCM, memory, retention, 6), "March C- misses a 5000-cycle retention fault");

  hb_ref_model paused(hb_cfg_large::build, table(hb_cfg_large::mems));
  paused.param_write(3, 6000);
  paused.prog_write(0, element({0}));
  paused.prog_write(1, with(element({2}), [](hb_element& e) {
                      e.pause = 3;
                      e.end = 1;
                    }));
  memory.clear_faults();
  memory.randomize(6);
  memory.inject(retention);
  std::vector<hb_mem_model*> memories(paused.memories(), nullptr);
  memories[9] = &memory;
  hb_run_result result = paused.run(single(paused, 9, HB_ALG_USER), memories);
  check(result.mems[9].fail && result.mems[9].count == 1, "a 6000-cycle pause finds it");
  check(!paused.param_write(0, 5) && paused.param_read(0) == 0, "PARAM entry 0 is read-only zero");

  // Static pattern fault: the victim follows its neighbors only in the named pattern
  hb_mem_model grid(hb_cfg_large::mems[0], 2, 2);
  grid.fill(0);
  hb_fault npsf;
  npsf.kind = hb_fault_kind::npsf_static;
  npsf.victim = {10, 3};
  npsf.pattern = 0x5;
  npsf.value = 1;
  grid.inject(npsf);
  grid.poke({9, 3}, 1);
  check(grid.stored({10, 3}) == 0, "pattern incomplete leaves the victim");
  uint32_t south = grid.pin_address(11, 0);
  hb_word ones = hb_word::ones(8);
  hb_word only_bit3;
  only_bit3.set_bit(3, true);
  grid.write(south, ones, only_bit3);
  check(grid.stored({11, 3}) == 1 && grid.stored({10, 3}) == 1, "pattern N and S set forces the victim");
  grid.write(grid.pin_address(10, 0), hb_word(), only_bit3);
  check(grid.stored({10, 3}) == 1, "victim cannot leave the forced value under the pattern");

  // Coupling: rising write on the aggressor inverts the victim
  hb_mem_model pair(hb_cfg_large::mems[0], 2, 2);
  pair.fill(0);
  hb_fault coupling;
  coupling.kind = hb_fault_kind::coupling_inversion;
  coupling.victim = {20, 1};
  coupling.aggressor = {21, 6};
  coupling.trigger = 1;
  pair.inject(coupling);
  pair.write(pair.pin_address(21, 0), ones);
  check(pair.stored({20, 1}) == 1, "rising aggressor inverts the victim");
  pair.write(pair.pin_address(21, 0), hb_word());
  check(pair.stored({20, 1}) == 1, "falling aggressor leaves it");
}

// Static neighborhood pattern test (Procedure II)

namespace {

// A memory of its own shape, outside every build. The scrambled variant reverses the row
// bits and inverts the lowest one.
hb_mem_cfg npsf_shape(int depth, int width, int cmux, int layout, int twist, bool scrambled) {
  hb_mem_cfg cfg = {};
  cfg.depth = depth;
  cfg.width = width;
  cfg.cmux = cmux;
  cfg.rows = depth / cmux;
  cfg.rlat = 1;
  cfg.ce_pol = 1;
  cfg.we_pol = 1;
  cfg.mask_pol = 1;
  cfg.layout = layout;
  cfg.twist = twist;
  cfg.weight = 1;
  while ((1 << cfg.caw) < cmux) ++cfg.caw;
  while ((1 << cfg.raw) < cfg.rows) ++cfg.raw;
  cfg.aw = cfg.raw + cfg.caw;
  while ((1 << cfg.bw) < width) ++cfg.bw;
  cfg.wbg = cfg.bw + 1;
  for (int k = 0; k < cfg.aw; ++k) cfg.perm[k] = k;
  if (scrambled) {
    for (int k = 0; k < cfg.raw; ++k) cfg.perm[cfg.caw + k] = cfg.caw + cfg.raw - 1 - k;
    cfg.inv[cfg.caw] = 1;
  }
  return cfg;
}

hb_build_cfg npsf_build() {
  hb_build_cfg build = hb_cfg_small::build;
  build.nmem = 1;
  build.ngrp = 1;
  build.spare_rows = 0;
  build.spare_cols = 0;
  return build;
}

std::string shape_name(const hb_mem_cfg& cfg) {
  char text[96];
  std::snprintf(text, sizeof text, "%dx%d cmux %d layout %d twist %d%s", cfg.depth, cfg.width,
                cfg.cmux, cfg.layout, cfg.twist, cfg.perm[cfg.caw] != cfg.caw ? " scrambled" : "");
  return text;
}

struct stream_outcome {
  uint64_t reads = 0;
  uint64_t fails = 0;
};

// Applies a model stream to a memory model as the lane would, with the observer shown
// every read before it happens
stream_outcome apply_stream(const std::vector<hb_op>& ops, hb_mem_model& memory,
                            hb_npsf_observer* observer) {
  stream_outcome outcome;
  hb_word ones = hb_word::ones(memory.cfg().width);
  for (const hb_op& op : ops) {
    if (op.kind == hb_op_kind::write) {
      memory.write(op.addr, op.data);
      continue;
    }
    if (observer) observer->read(op.addr);
    hb_word actual = memory.read(op.addr) & ones;
    ++outcome.reads;
    if (actual != op.data) ++outcome.fails;
    if (op.kind == hb_op_kind::rwc) memory.write(op.addr, ~actual & ones);
  }
  return outcome;
}

int role_letter(char letter) {
  switch (letter) {
    case 'T':
      return HB_NPSF_T;
    case 'B':
      return HB_NPSF_B;
    case 'L':
      return HB_NPSF_L;
    case 'R':
      return HB_NPSF_R;
    default:
      return HB_NPSF_BASE;
  }
}

}  // namespace

static void test_npsf_roles() {
  // Rows 0 to 7 of the cell assignment as the specification draws them, a dot for a base cell
  const char* drawn[2][8] = {
      {"T.B.L.R.", ".R.T.B.L", "B.L.R.T.", ".T.B.L.R", "L.R.T.B.", ".B.L.R.T", "R.T.B.L.",
       ".L.R.T.B"},
      {".T.B.L.R", "L.R.T.B.", ".B.L.R.T", "R.T.B.L.", ".L.R.T.B", "T.B.L.R.", ".R.T.B.L",
       "B.L.R.T."}};
  bool same = true;
  bool periodic = true;
  bool one_set = true;
  for (int set = 0; set < 2; ++set)
    for (int r = 0; r < 24; ++r)
      for (int pc = 0; pc < 24; ++pc) {
        int role = hb_npsf_role_of(r, pc, set);
        same = same && role == role_letter(drawn[set][r % 8][pc % 8]);
        periodic = periodic && role == hb_npsf_role_of(r + 8, pc, set) &&
                   role == hb_npsf_role_of(r, pc + 8, set);
        if (set == 0)
          one_set = one_set && ((role == HB_NPSF_BASE) !=
                                (hb_npsf_role_of(r, pc, 1) == HB_NPSF_BASE)) &&
                    ((role == HB_NPSF_BASE) == (((r + pc) & 1) == 1));
      }
  check(same, "cell roles of sets A and B equal the drawn assignment");
  check(periodic, "cell roles repeat every 8 rows and 8 columns");
  check(one_set, "every cell is a base cell of exactly one set, set A where r + pc is odd");

  // Each base cell sees one neighbor of every subgroup, at the codes the rule names
  bool one_each = true;
  bool codes = true;
  for (int set = 0; set < 2; ++set)
    for (int r = 1; r < 23; ++r)
      for (int pc = 1; pc < 23; ++pc) {
        if (hb_npsf_role_of(r, pc, set) != HB_NPSF_BASE) continue;
        int x = hb_npsf_code(r, pc, set);
        int roles[4] = {hb_npsf_role_of(r - 1, pc, set), hb_npsf_role_of(r + 1, pc, set),
                        hb_npsf_role_of(r, pc - 1, set), hb_npsf_role_of(r, pc + 1, set)};
        int seen = 0;
        for (int role : roles)
          if (role != HB_NPSF_BASE) seen |= 1 << role;
        one_each = one_each && seen == 15;
        codes = codes && hb_npsf_code(r - 1, pc, set) == (x + 3) % 8 &&
                hb_npsf_code(r + 1, pc, set) == (x + 5) % 8 &&
                hb_npsf_code(r, pc - 1, set) == (x + 7) % 8 &&
                hb_npsf_code(r, pc + 1, set) == (x + 1) % 8;
      }
  check(one_each, "every base cell has exactly one neighbor of each subgroup");
  check(codes, "neighbor codes are x+3, x-3, x-1 and x+1");

  // Table 4 of the reference, columns T B L R
  const char* table4[16] = {"0000", "0001", "0011", "0010", "0110", "0111", "0101", "0100",
                            "1100", "1101", "1111", "1110", "1010", "1011", "1001", "1000"};
  bool order = true;
  bool distance = true;
  int all = 0;
  for (int p = 0; p < 16; ++p) {
    int value = 0;
    for (int k = 0; k < 4; ++k) value = value * 2 + (table4[p][k] - '0');
    order = order && hb_npsf_pattern(p) == value && hb_npsf_pattern(p + 16) == value;
    distance = distance && __builtin_popcount(hb_npsf_pattern(p) ^ hb_npsf_pattern(p + 1)) == 1;
    all |= 1 << hb_npsf_pattern(p);
  }
  check(order, "pattern steps follow Table 4 and repeat after 16");
  check(distance && all == 0xFFFF, "the 16 patterns differ by one subgroup from step to step");

  // The specification's example: cmux 2, row 1, position 1, iteration 5
  std::vector<hb_mem_cfg> one = {npsf_shape(256, 16, 2, 0, 0, false)};
  hb_ref_model model(npsf_build(), one);
  hb_word set_a = model.data_word(0, 5, 1, 1, 5, false);
  hb_word base_zero = model.data_word(0, 6, 1, 1, 5, false);
  hb_word base_one = model.data_word(0, 6, 1, 1, 5, true);
  check(set_a.bit(0) && set_a.bit(3) && !base_zero.bit(0) && !base_zero.bit(3) &&
            base_one.bit(0) && base_one.bit(3),
        "example of the specification: bits 0 and 3 at row 1, position 1, iteration 5");
  check(model.data_word(0, 5, 1, 1, 5, true) == set_a,
        "inv leaves the neighbor cells of set A alone");
}

static void test_npsf_program() {
  const std::vector<uint64_t>& rom = hb_ref_model::builtin(HB_ALG_PROC2);
  check(rom.size() == 5, "Procedure II has five elements");
  if (rom.size() != 5) return;
  const int bgs[5] = {0, 5, 5, 6, 6};
  bool fields = true;
  for (int e = 0; e < 5; ++e) {
    hb_element element = hb_element::decode(rom[e]);
    bool base = e == 2 || e == 4;
    fields = fields && element.bg == bgs[e] && element.dir == 0 && element.order == 0 &&
             element.amode == 0 && element.isel == 0 && element.pause == 0 &&
             element.hammer == 0 && element.loop == base && element.end == (e == 4);
    if (base) {
      const int kinds[5] = {1, 0, 1, 0, 1};
      const int invs[5] = {0, 1, 1, 0, 0};
      fields = fields && element.nops == 5 && element.lvl == 0 && element.lstart == e - 1 &&
               element.lcount == 1;
      for (int k = 0; k < 5; ++k)
        fields = fields && element.op_kind[k] == kinds[k] && element.op_inv[k] == invs[k];
    } else {
      fields = fields && element.nops == 1 && element.op_kind[0] == 0 && element.op_inv[0] == 0;
    }
  }
  check(fields, "Procedure II elements as listed, loops on PARAM[1]");

  // 65 executed elements, iterations 0 to 15 in each loop
  hb_ref_model small(hb_cfg_small::build, table(hb_cfg_small::mems));
  std::vector<hb_step> steps;
  int error_element = 0;
  hb_element_error error =
      small.schedule(HB_ALG_PROC2, 0, small.bounds(1), steps, error_element);
  bool iterations = steps.size() == 65;
  for (size_t k = 1; k < steps.size() && iterations; ++k) {
    int element = k <= 32 ? 1 + static_cast<int>((k - 1) % 2) : 3 + static_cast<int>((k - 33) % 2);
    uint32_t iteration = static_cast<uint32_t>(k <= 32 ? (k - 1) / 2 : (k - 33) / 2);
    iterations = steps[k].element == element && steps[k].iteration == iteration;
  }
  check(error == hb_element_error::none && iterations, "Procedure II executes 65 elements");

  // No RWC, so 193N issue slots at any L on every memory of the three builds (the 193N
  // operation count is checked with the other built-ins), 96N of them reads
  bool no_rwc = true;
  for (uint64_t value : rom) {
    hb_element element = hb_element::decode(value);
    for (int k = 0; k < element.nops; ++k) no_rwc = no_rwc && element.op_kind[k] != 2;
  }
  check(no_rwc, "Procedure II has no RWC");
  for (const build_entry& entry : builds()) {
    hb_ref_model model(entry.build, entry.mems);
    bool slots = true;
    bool split = true;
    for (int m = 0; m < model.memories(); ++m) {
      uint64_t sum = 0;
      for (uint64_t value : model.element_slots(m, HB_ALG_PROC2, 0, model.bounds(m))) sum += value;
      slots = slots && sum == 193u * entry.mems[m].depth;
      uint64_t reads = 0;
      uint64_t writes = 0;
      for (const hb_op& op : model.op_stream(m, HB_ALG_PROC2)) {
        reads += op.kind == hb_op_kind::read;
        writes += op.kind == hb_op_kind::write;
      }
      split = split && reads == 96u * entry.mems[m].depth && writes == 97u * entry.mems[m].depth;
    }
    check(slots, std::string(entry.name) + " Procedure II takes 193N issue slots");
    check(split, std::string(entry.name) + " Procedure II issues 96N reads and 97N writes");
  }

  // Another loop count runs that many steps, and a count of 1 runs step 0 only
  hb_ref_model short_run(hb_cfg_small::build, table(hb_cfg_small::mems));
  short_run.param_write(1, 1);
  check(short_run.op_stream(1, HB_ALG_PROC2).size() == 13u * 64, "PARAM[1] of 1 runs one step per set");
  short_run.param_write(1, 20);
  std::vector<hb_op> long_ops = short_run.op_stream(1, HB_ALG_PROC2);
  bool wraps = long_ops.size() == 241u * 64;
  for (const hb_op& op : long_ops)
    if (op.element == 1 && op.iteration == 17) {
      wraps = wraps && op.data == short_run.data_word(1, 5, op.row, op.position, 1, false);
      break;
    }
  check(wraps, "PARAM[1] of 20 runs 20 steps and step 17 repeats step 1");
}

// Cell by cell, every pattern write leaves the pattern of its step, changes exactly the
// subgroup that Table 4 changes and leaves the base cells at 0
static void test_npsf_steps() {
  struct pick {
    const char* name;
    hb_build_cfg build;
    std::vector<hb_mem_cfg> mems;
    int mem;
  };
  std::vector<pick> picks = {
      {"large mem 0", hb_cfg_large::build, table(hb_cfg_large::mems), 0},
      {"large mem 9", hb_cfg_large::build, table(hb_cfg_large::mems), 9},
      {"small mem 7", hb_cfg_small::build, table(hb_cfg_small::mems), 7},
      {"large mem 23", hb_cfg_large::build, table(hb_cfg_large::mems), 23},
      {"256x16 cmux 2", npsf_build(), {npsf_shape(256, 16, 2, 1, 2, true)}, 0},
  };
  for (const pick& item : picks) {
    hb_ref_model model(item.build, item.mems);
    const hb_mem_cfg& cfg = item.mems[item.mem];
    int cols = cfg.width * cfg.cmux;
    hb_mem_model memory(cfg, item.build.spare_rows, item.build.spare_cols);
    memory.randomize(17);
    std::vector<hb_op> ops = model.op_stream(item.mem, HB_ALG_PROC2);

    bool values = true;
    bool one_subgroup = true;
    bool restored = true;
    bool final_t = true;
    int patterns = 0;
    std::vector<uint8_t> previous;
    std::vector<uint8_t> after_write;
    // Element 0 leaves every cell at 0, which is step 0 of set A
    int last_set = 0;
    uint32_t last_iteration = 0;
    auto grid = [&] {
      std::vector<uint8_t> cells(static_cast<size_t>(cfg.rows) * cols);
      for (int r = 0; r < cfg.rows; ++r)
        for (int c = 0; c < cols; ++c) cells[r * cols + c] = memory.stored({r, c});
      return cells;
    };
    size_t k = 0;
    while (k < ops.size()) {
      int step = ops[k].step;
      int element = ops[k].element;
      uint32_t iteration = ops[k].iteration;
      for (; k < ops.size() && ops[k].step == step; ++k) {
        const hb_op& op = ops[k];
        if (op.kind == hb_op_kind::write) {
          memory.write(op.addr, op.data);
        } else {
          hb_word actual = memory.read(op.addr);
          values = values && actual == op.data;
        }
      }
      std::vector<uint8_t> cells = grid();
      if (element == 1 || element == 3) {
        int set = element == 1 ? 0 : 1;
        for (int r = 0; r < cfg.rows; ++r)
          for (int c = 0; c < cols; ++c)
            values = values && cells[r * cols + c] == hb_npsf_value(r, c, set, iteration, 0);
        if (!previous.empty()) {
          int changed = hb_npsf_pattern(last_iteration) ^
                        (last_set == set ? hb_npsf_pattern(iteration) : 0);
          bool exact = __builtin_popcount(changed) == (element == 1 && iteration == 0 ? 0 : 1);
          for (int r = 0; r < cfg.rows; ++r)
            for (int c = 0; c < cols; ++c) {
              bool flips = hb_npsf_value(r, c, last_set, last_iteration, 0) !=
                           hb_npsf_value(r, c, set, iteration, 0);
              exact = exact && (cells[r * cols + c] != previous[r * cols + c]) == flips;
            }
          one_subgroup = one_subgroup && exact;
          if (element == 3 && iteration == 0) final_t = final_t && changed == 8;
        }
        last_set = set;
        last_iteration = iteration;
        after_write = cells;
        patterns |= 1 << hb_npsf_pattern(iteration);
      } else if (element == 2 || element == 4) {
        restored = restored && cells == after_write;
        previous = cells;
      } else {
        previous = cells;
      }
    }
    check(values, std::string(item.name) + ": every cell holds its pattern value and every read passes");
    check(one_subgroup, std::string(item.name) + ": each pattern write changes exactly one subgroup");
    check(final_t, std::string(item.name) + ": step 0 of set B clears the T cells of set A");
    check(restored && patterns == 0xFFFF,
          std::string(item.name) + ": base cells end each step at 0, all 16 patterns applied");
  }
}

// DR-3: the model's stream on 256 by 16 memories with column mux 2 and 1 gives every cell
// with four neighbors all 32 combinations of its value and its neighbors' values
static void test_npsf_coverage() {
  std::vector<hb_mem_cfg> shapes = {
      npsf_shape(256, 16, 2, 0, 0, false), npsf_shape(256, 16, 1, 0, 0, false),
      npsf_shape(256, 16, 2, 1, 2, true), npsf_shape(256, 16, 1, 0, 1, true)};
  for (const hb_mem_cfg& cfg : shapes) {
    hb_ref_model model(npsf_build(), {cfg});
    hb_mem_model memory(cfg, 0, 0);
    memory.randomize(29);
    hb_npsf_observer observer(memory);
    std::vector<hb_op> ops = model.op_stream(0, HB_ALG_PROC2);
    stream_outcome outcome = apply_stream(ops, memory, &observer);
    int cells = observer.interior_cells();
    int complete = observer.complete_cells();
    std::printf("INFO  DR-3 %s: %d of %d cells with four neighbors saw all 32 combinations, "
                "%llu reads, %llu fails\n",
                shape_name(cfg).c_str(), complete, cells,
                static_cast<unsigned long long>(outcome.reads),
                static_cast<unsigned long long>(outcome.fails));
    check(outcome.fails == 0 && outcome.reads == 96u * cfg.depth,
          "fault-free " + shape_name(cfg) + " passes Procedure II with 96N reads");
    check(cells == (cfg.rows - 2) * (cfg.width * cfg.cmux - 2) && complete == cells,
          "DR-3: all 32 combinations at every cell with four neighbors, " + shape_name(cfg));
  }

  // The same on the memories of both builds up to 2,048 words, with their spares in place
  for (const build_entry& entry : builds()) {
    if (std::string(entry.name) == "large8") continue;
    hb_ref_model model(entry.build, entry.mems);
    int memories = 0;
    int incomplete = 0;
    for (int m = 0; m < model.memories(); ++m) {
      const hb_mem_cfg& cfg = entry.mems[m];
      if (cfg.depth > 2048) continue;
      hb_mem_model memory(cfg, entry.build.spare_rows, entry.build.spare_cols);
      memory.randomize(31 + m);
      hb_npsf_observer observer(memory);
      stream_outcome outcome = apply_stream(model.op_stream(m, HB_ALG_PROC2), memory, &observer);
      ++memories;
      if (outcome.fails || observer.complete_cells() != observer.interior_cells()) {
        ++incomplete;
        std::printf("INFO  %s: %d of %d cells complete, %llu fails\n", where(entry, m).c_str(),
                    observer.complete_cells(), observer.interior_cells(),
                    static_cast<unsigned long long>(outcome.fails));
      }
    }
    check(memories > 0 && incomplete == 0,
          std::string(entry.name) + ": all 32 combinations at every inner cell of every memory up to 2,048 words");
  }
}

// Every static NPSF with four neighbors, and at the edges with two or three, is found
// Victims of the NPSF detection checks: the corners of the inner cells, two cells of the
// middle row (one of each set), and cells of the first and last rows and columns
static std::vector<hb_cell> npsf_victims(int rows, int cols) {
  return {{1, 1},          {rows - 2, cols - 2},     {1, cols - 2},
          {rows - 2, 1},   {rows / 2, cols / 2},     {rows / 2, cols / 2 + 1},
          {0, 0},          {rows - 1, cols - 1},     {0, cols / 2},
          {rows / 2, cols - 1}};
}

static void test_npsf_detection() {
  std::vector<hb_mem_cfg> shapes = {npsf_shape(256, 16, 2, 0, 0, false),
                                    npsf_shape(256, 16, 1, 0, 0, false)};
  for (const hb_mem_cfg& cfg : shapes) {
    hb_ref_model model(npsf_build(), {cfg});
    std::vector<hb_op> ops = model.op_stream(0, HB_ALG_PROC2);
    int rows = cfg.rows;
    int cols = cfg.width * cfg.cmux;
    hb_mem_model memory(cfg, 0, 0);
    auto found = [&](const hb_cell& victim, int pattern, int value, uint64_t seed) {
      memory.clear_faults();
      memory.randomize(seed);
      hb_fault fault;
      fault.kind = hb_fault_kind::npsf_static;
      fault.victim = victim;
      fault.pattern = pattern;
      fault.value = value;
      memory.inject(fault);
      return apply_stream(ops, memory, nullptr).fails;
    };

    // All 32 pairs at the corners, the edges and both kinds of base cell
    const std::vector<hb_cell> victims = npsf_victims(rows, cols);
    int missed = 0;
    int tried = 0;
    for (const hb_cell& victim : victims)
      for (int pair = 0; pair < 32; ++pair) {
        ++tried;
        if (!found(victim, pair & 15, pair >> 4, 100 + pair)) ++missed;
      }
    check(missed == 0, "Procedure II finds all 32 static NPSFs at corners, edges and both sets, " +
                           shape_name(cfg) + " (" + std::to_string(tried) + " faults)");

    // Every sixth inner cell, which meets every row and column class of the tiling, with
    // the pair stepping through all 32
    missed = 0;
    tried = 0;
    for (int r = 1; r + 1 < rows; ++r)
      for (int c = 1; c + 1 < cols; ++c) {
        if ((r * cols + c) % 6) continue;
        int pair = (r * 7 + c * 3) % 32;
        ++tried;
        if (!found({r, c}, pair & 15, pair >> 4, static_cast<uint64_t>(r * cols + c))) ++missed;
      }
    check(missed == 0, "Procedure II finds a static NPSF at every sixth inner cell, " +
                           shape_name(cfg) + " (" + std::to_string(tried) + " faults)");
  }

  // The stream applied here counts the fails exactly as the run does
  hb_ref_model model(hb_cfg_large::build, table(hb_cfg_large::mems));
  hb_mem_model memory(hb_cfg_large::mems[29], 2, 2);
  bool same = true;
  for (int pair = 0; pair < 32; pair += 5) {
    hb_fault fault;
    fault.kind = hb_fault_kind::npsf_static;
    fault.victim = {10 + pair, 3 + pair};
    fault.pattern = pair & 15;
    fault.value = pair >> 4;
    memory.clear_faults();
    memory.randomize(pair);
    memory.inject(fault);
    hb_mem_model copy(memory);
    uint64_t fails = apply_stream(model.op_stream(29, HB_ALG_PROC2), memory, nullptr).fails;
    std::vector<hb_mem_model*> memories(model.memories(), nullptr);
    memories[29] = &copy;
    hb_run_result result = model.run(single(model, 29, HB_ALG_PROC2), memories);
    same = same && fails > 0 && result.mems[29].count == fails && result.mems[29].fail;
  }
  check(same, "run() counts the same Procedure II fails as the plain stream on large mem 29");
}

static hb_fault blocked_fault(const hb_cell& victim, int pattern, int value) {
  hb_fault fault;
  fault.kind = hb_fault_kind::npsf_blocked;
  fault.victim = victim;
  fault.pattern = pattern;
  fault.value = value;
  return fault;
}

// Blocked transitions under a pattern: every one is found by Procedure II, and the
// four-operation list misses some of the blocked falls but no blocked rise
static void test_npsf_blocked() {
  std::vector<hb_mem_cfg> shapes = {npsf_shape(256, 16, 2, 0, 0, false),
                                    npsf_shape(256, 16, 1, 0, 0, false)};
  for (const hb_mem_cfg& cfg : shapes) {
    hb_ref_model model(npsf_build(), {cfg});
    hb_ref_model four(npsf_build(), {cfg});
    std::vector<uint64_t> program = hb_ref_model::procedure_2_four_op();
    for (size_t k = 0; k < program.size(); ++k) four.prog_write(static_cast<int>(k), program[k]);
    std::vector<hb_op> ops = model.op_stream(0, HB_ALG_PROC2);
    std::vector<hb_op> four_ops = four.op_stream(0, HB_ALG_USER);
    int rows = cfg.rows;
    int cols = cfg.width * cfg.cmux;
    hb_mem_model memory(cfg, 0, 0);
    auto fails = [&](const std::vector<hb_op>& stream, const hb_fault& fault, uint64_t seed) {
      memory.clear_faults();
      memory.randomize(seed);
      memory.inject(fault);
      return apply_stream(stream, memory, nullptr).fails;
    };

    // The victims of the forced-value faults, every pattern and direction
    const std::vector<hb_cell> victims = npsf_victims(rows, cols);
    int missed = 0;
    int tried = 0;
    int four_falls = 0;
    int four_rises = 0;
    for (const hb_cell& victim : victims)
      for (int pair = 0; pair < 32; ++pair) {
        hb_fault fault = blocked_fault(victim, pair & 15, pair >> 4);
        ++tried;
        if (!fails(ops, fault, 300 + pair)) ++missed;
        if (!fails(four_ops, fault, 300 + pair)) ++(fault.value ? four_rises : four_falls);
      }
    std::printf("INFO  %s: blocked transitions at the ten victims, %d of %d found, the "
                "four-operation list misses %d of %d falls and %d of %d rises\n",
                shape_name(cfg).c_str(), tried - missed, tried, four_falls, tried / 2, four_rises,
                tried / 2);
    check(missed == 0, "Procedure II finds all 32 blocked transitions at corners, edges and both "
                       "sets, " + shape_name(cfg) + " (" + std::to_string(tried) + " faults)");
    check(four_falls > 0 && four_rises == 0,
          "without the last r0 some blocked falls and no blocked rise escape, " +
              shape_name(cfg));

    // Every sixth inner cell with the pattern stepping through all 16, both directions
    missed = 0;
    tried = 0;
    four_falls = 0;
    for (int r = 1; r + 1 < rows; ++r)
      for (int c = 1; c + 1 < cols; ++c) {
        if ((r * cols + c) % 6) continue;
        int pattern = (r * 7 + c * 3) % 16;
        for (int value = 0; value < 2; ++value) {
          hb_fault fault = blocked_fault({r, c}, pattern, value);
          uint64_t seed = static_cast<uint64_t>(r * cols + c);
          ++tried;
          if (!fails(ops, fault, seed)) ++missed;
          if (!value && !fails(four_ops, fault, seed)) ++four_falls;
        }
      }
    std::printf("INFO  %s: every sixth inner cell, %d of %d blocked transitions found, the "
                "four-operation list misses %d of %d falls\n",
                shape_name(cfg).c_str(), tried - missed, tried, four_falls, tried / 2);
    check(missed == 0, "Procedure II finds a blocked transition at every sixth inner cell, " +
                           shape_name(cfg) + " (" + std::to_string(tried) + " faults)");
  }

  // The cells of the top-level cases, with the build's spares: the patterns whose blocked
  // fall the four-operation list misses
  struct top_case {
    const char* name;
    hb_build_cfg build;
    std::vector<hb_mem_cfg> mems;
    int mem;
    int bit;
    int row;
    int position;
  };
  const std::vector<top_case> cases = {
      {"small mem 7", hb_cfg_small::build, table(hb_cfg_small::mems), 7, 11, 24, 1},
      {"large mem 9", hb_cfg_large::build, table(hb_cfg_large::mems), 9, 10, 2, 5},
  };
  for (const top_case& item : cases) {
    hb_ref_model model(item.build, item.mems);
    hb_ref_model four(item.build, item.mems);
    std::vector<uint64_t> program = hb_ref_model::procedure_2_four_op();
    for (size_t k = 0; k < program.size(); ++k) four.prog_write(static_cast<int>(k), program[k]);
    const hb_mem_cfg& cfg = item.mems[item.mem];
    hb_mem_model memory(cfg, item.build.spare_rows, item.build.spare_cols);
    hb_cell victim = {item.row, hb_bitline(cfg, item.bit, item.position)};
    std::string escaped;
    bool all = true;
    for (int pair = 0; pair < 32; ++pair) {
      hb_fault fault = blocked_fault(victim, pair & 15, pair >> 4);
      all = all && detects(model, item.mem, HB_ALG_PROC2, memory, fault, 500 + pair);
      if (!detects(four, item.mem, HB_ALG_USER, memory, fault, 500 + pair)) {
        char text[16];
        std::snprintf(text, sizeof text, " %s%x", fault.value ? "rise " : "", fault.pattern);
        escaped += text;
      }
    }
    std::printf("INFO  %s bit %d row %d position %d (cell %d, %d, set %c): the four-operation "
                "list misses the blocked falls of patterns%s\n",
                item.name, item.bit, item.row, item.position, victim.row, victim.col,
                hb_npsf_role_of(victim.row, victim.col, 0) == HB_NPSF_BASE ? 'A' : 'B',
                escaped.c_str());
    check(all, std::string(item.name) + ": Procedure II finds all 32 blocked transitions at bit " +
                   std::to_string(item.bit) + ", row " + std::to_string(item.row));
    check(!escaped.empty() && escaped.find("rise") == std::string::npos,
          std::string(item.name) + ": the four-operation list misses some blocked falls there");
  }
}

// Exact fault definitions on physical cells and stored values

static hb_fault coupling_fault(hb_fault_kind kind, hb_cell victim, hb_cell aggressor,
                               int trigger, int value) {
  hb_fault fault;
  fault.kind = kind;
  fault.victim = victim;
  fault.aggressor = aggressor;
  fault.trigger = trigger;
  fault.value = value;
  return fault;
}

static bool rejects(const hb_mem_cfg& cfg, const hb_fault& fault) {
  hb_mem_model memory(cfg, 2, 2);
  try {
    memory.inject(fault);
  } catch (const std::invalid_argument&) {
    return true;
  }
  return false;
}

static void test_fault_definitions() {
  // Large mem 3: 64 rows, 32 bits, column mux 4, twist 2, scrambled
  const hb_mem_cfg& cfg = hb_cfg_large::mems[3];
  hb_word ones = hb_word::ones(cfg.width);
  auto pin_value = [&](hb_mem_model& memory, const hb_cell& cell) {
    return memory.stored(cell) ^ memory.twist(cell.row, cell.col);
  };
  auto word_of = [&](const hb_cell& cell, int& bit, int& position) {
    bit = cell.col / cfg.cmux;
    for (position = 0; position < cfg.cmux; ++position)
      if (hb_bitline(cfg, bit, position) == cell.col) return;
  };

  // Coupling, every kind, trigger and forced value, with the aggressor in four places
  const hb_cell victim = {10, hb_bitline(cfg, 5, 2)};
  const hb_cell places[4] = {{10, hb_bitline(cfg, 9, 2)},
                             {10, hb_bitline(cfg, 20, 0)},
                             {11, victim.col},
                             {50, hb_bitline(cfg, 30, 3)}};
  const char* place_names[4] = {"same word", "same row", "next row", "far away"};
  for (int place = 0; place < 4; ++place) {
    for (int kind = 0; kind < 2; ++kind) {
      for (int trigger = 0; trigger < 2; ++trigger) {
        for (int value = 0; value < (kind ? 2 : 1); ++value) {
          for (int start = 0; start < 2; ++start) {
            hb_fault_kind fault_kind =
                kind ? hb_fault_kind::coupling_idempotent : hb_fault_kind::coupling_inversion;
            hb_mem_model memory(cfg, 2, 2);
            memory.fill(0);
            memory.inject(coupling_fault(fault_kind, victim, places[place], trigger, value));
            int vbit;
            int vposition;
            word_of(victim, vbit, vposition);
            int abit;
            int aposition;
            word_of(places[place], abit, aposition);
            uint32_t vpin = memory.pin_address(victim.row, vposition);
            uint32_t apin = memory.pin_address(places[place].row, aposition);

            // Aggressor to the state before its trigger, victim to its start value
            int before = trigger ? 0 : 1;
            hb_word amask;
            amask.set_bit(abit, true);
            hb_word vmask;
            vmask.set_bit(vbit, true);
            int atwist = memory.twist(places[place].row, places[place].col);
            int vtwist = memory.twist(victim.row, victim.col);
            memory.write(apin, (before ^ atwist) ? ones : hb_word(), amask);
            memory.write(vpin, (start ^ vtwist) ? ones : hb_word(), vmask);
            bool held = memory.stored(places[place]) == before && memory.stored(victim) == start;

            // The other transition leaves the victim alone, the trigger acts
            memory.write(apin, (before ^ atwist) ? ones : hb_word(), amask);
            bool quiet = memory.stored(victim) == start;
            memory.write(apin, (trigger ^ atwist) ? ones : hb_word(), amask);
            int expected = kind ? value : !start;
            std::string name = std::string(hb_fault_kind_name(fault_kind)) + " " +
                               place_names[place] + (trigger ? " rising" : " falling") +
                               " value " + std::to_string(value) + " start " +
                               std::to_string(start);
            check(held && quiet && memory.stored(victim) == expected, name);
            memory.write(apin, (trigger ^ atwist) ? ones : hb_word(), amask);
            check(memory.stored(victim) == expected, name + ", no transition no effect");
          }
        }
      }
    }
  }

  // One write that moves aggressor and victim together: the coupling acts last, whichever
  // bit comes first in the word
  for (int low = 0; low < 2; ++low) {
    hb_mem_model memory(cfg, 2, 2);
    memory.fill(0);
    hb_cell aggressor = {20, hb_bitline(cfg, low ? 2 : 28, 1)};
    hb_cell target = {20, hb_bitline(cfg, 14, 1)};
    memory.inject(coupling_fault(hb_fault_kind::coupling_idempotent, target, aggressor,
                                 !memory.twist(aggressor.row, aggressor.col), 0));
    uint32_t pin = memory.pin_address(20, 1);
    memory.write(pin, ones);
    check(memory.stored(aggressor) == 1 && memory.stored(target) == 0,
          std::string("same-word write: coupling wins with the aggressor ") +
              (low ? "below" : "above") + " the victim");
  }
  check(rejects(cfg, coupling_fault(hb_fault_kind::coupling_inversion, victim, victim, 1, 0)),
        "a cell cannot couple to itself");

  // Pattern fault: forced while the four neighbors hold the pattern, then free again
  {
    hb_mem_model memory(cfg, 2, 2);
    memory.fill(0);
    hb_cell base = {30, hb_bitline(cfg, 12, 1)};
    hb_fault npsf;
    npsf.kind = hb_fault_kind::npsf_static;
    npsf.victim = base;
    npsf.pattern = 0xA;
    npsf.value = 1;
    memory.inject(npsf);
    const int offsets[4][2] = {{-1, 0}, {0, 1}, {1, 0}, {0, -1}};
    bool match_only = true;
    for (int pattern = 0; pattern < 16; ++pattern) {
      memory.fill(0);
      for (int n = 0; n < 4; ++n)
        memory.poke({base.row + offsets[n][0], base.col + offsets[n][1]}, (pattern >> n) & 1);
      int bit;
      int position;
      word_of(base, bit, position);
      hb_word mask;
      mask.set_bit(bit, true);
      memory.write(memory.pin_address(base.row, position),
                   memory.twist(base.row, base.col) ? ones : hb_word(), mask);
      match_only = match_only && memory.stored(base) == (pattern == 0xA ? 1 : 0);
    }
    check(match_only, "pattern fault forces the base cell in its own pattern and no other");
    memory.write(memory.pin_address(base.row - 1, 0), ones);
    memory.write(memory.pin_address(base.row - 1, 0), hb_word());
    int bit;
    int position;
    word_of(base, bit, position);
    hb_word mask;
    mask.set_bit(bit, true);
    memory.write(memory.pin_address(base.row, position),
                 memory.twist(base.row, base.col) ? ones : hb_word(), mask);
    check(memory.stored(base) == 0, "pattern gone, the base cell takes a write");

    // On the last main row the spare row below is no neighbor
    hb_mem_model edge(cfg, 2, 2);
    edge.fill(0);
    hb_fault last = npsf;
    last.victim = {cfg.rows - 1, 7};
    last.pattern = 0x0;
    edge.inject(last);
    edge.poke({cfg.rows, 7}, 1);
    int edge_bit;
    int edge_position;
    word_of(last.victim, edge_bit, edge_position);
    hb_word edge_mask;
    edge_mask.set_bit(edge_bit, true);
    edge.write(edge.pin_address(cfg.rows - 1, edge_position),
               edge.twist(cfg.rows - 1, 7) ? ones : hb_word(), edge_mask);
    check(edge.stored(last.victim) == 1, "missing south neighbor is ignored on the last row");
  }
  check(rejects(cfg, [] {
          hb_fault fault;
          fault.kind = hb_fault_kind::npsf_static;
          fault.pattern = 16;
          return fault;
        }()),
        "pattern above 15 is rejected");

  // Blocked transition: the write to the blocked value fails only under the pattern, and
  // the write the other way always works
  {
    hb_mem_model memory(cfg, 2, 2);
    hb_cell base = {30, hb_bitline(cfg, 12, 1)};
    const int offsets[4][2] = {{-1, 0}, {0, 1}, {1, 0}, {0, -1}};
    int bit;
    int position;
    word_of(base, bit, position);
    hb_word mask;
    mask.set_bit(bit, true);
    uint32_t pin = memory.pin_address(base.row, position);
    int twisted = memory.twist(base.row, base.col);
    for (int value = 0; value < 2; ++value) {
      memory.clear_faults();
      memory.inject(blocked_fault(base, 0x6, value));
      bool blocked_only = true;
      bool other_way = true;
      for (int pattern = 0; pattern < 16; ++pattern) {
        memory.fill(0);
        for (int n = 0; n < 4; ++n)
          memory.poke({base.row + offsets[n][0], base.col + offsets[n][1]}, (pattern >> n) & 1);
        memory.poke(base, !value);
        memory.write(pin, (value ^ twisted) ? ones : hb_word(), mask);
        blocked_only = blocked_only && memory.stored(base) == (pattern == 0x6 ? !value : value);
        memory.poke(base, value);
        memory.write(pin, (!value ^ twisted) ? ones : hb_word(), mask);
        other_way = other_way && memory.stored(base) == !value;
      }
      check(blocked_only, std::string("blocked ") + (value ? "rise" : "fall") +
                              " fails under its own pattern and no other");
      check(other_way, std::string("blocked ") + (value ? "rise" : "fall") +
                           ": the write the other way always works");
    }

    // Column mux 1: the east neighbor is in the base cell's word, and the pattern as the
    // write begins decides
    hb_mem_cfg narrow = npsf_shape(256, 16, 1, 0, 0, false);
    hb_mem_model word(narrow, 0, 0);
    hb_cell cell = {5, 6};
    word.inject(blocked_fault(cell, 0x0, 0));
    word.fill(0);
    word.poke(cell, 1);
    hb_word east;
    east.set_bit(7, true);
    word.write(5, east);
    bool before = word.stored(cell) == 1 && word.stored({5, 7}) == 1;
    word.poke(cell, 1);
    word.write(5, hb_word());
    bool after = word.stored(cell) == 0 && word.stored({5, 7}) == 0;
    check(before && after, "a neighbor written with the base cell counts with its old value");
  }
  check(rejects(cfg, blocked_fault({30, 5}, 16, 0)), "blocked pattern above 15 is rejected");

  // Disturb: flips on exactly the K-th activation since the victim's last write
  const uint64_t counts[4] = {1, 2, 37, 65535};
  for (uint64_t count : counts) {
    hb_mem_model memory(cfg, 2, 2);
    memory.fill(0);
    hb_fault disturb;
    disturb.kind = hb_fault_kind::disturb;
    disturb.victim = {41, 17};
    disturb.aggressor = {40, 0};
    disturb.count = count;
    memory.inject(disturb);
    uint32_t aggressor_pin = memory.pin_address(40, 3);
    for (uint64_t k = 1; k < count; ++k) {
      if (k & 1)
        memory.read(aggressor_pin);
      else
        memory.write(aggressor_pin, ones);
    }
    int before = memory.stored(disturb.victim);
    memory.read(aggressor_pin);
    int flipped = memory.stored(disturb.victim);
    for (int k = 0; k < 5; ++k) memory.read(aggressor_pin);
    check(before == 0 && flipped == 1 && memory.stored(disturb.victim) == 1,
          "disturb flips on activation " + std::to_string(count) + " and only once");
  }
  {
    hb_mem_model memory(cfg, 2, 2);
    memory.fill(0);
    hb_fault disturb;
    disturb.kind = hb_fault_kind::disturb;
    disturb.victim = {41, 17};
    disturb.aggressor = {42, 0};
    disturb.count = 3;
    memory.inject(disturb);
    uint32_t aggressor_pin = memory.pin_address(42, 0);
    int bit;
    int position;
    word_of(disturb.victim, bit, position);
    memory.read(aggressor_pin);
    memory.read(aggressor_pin);
    memory.write(memory.pin_address(41, position), ones);
    memory.read(aggressor_pin);
    memory.read(aggressor_pin);
    int held = memory.stored(disturb.victim);
    memory.read(aggressor_pin);
    check(held == (1 ^ memory.twist(41, 17)) && memory.stored(disturb.victim) == !held,
          "a write to the victim restarts the activation count");
    memory.read(memory.pin_address(40, 0));
    check(memory.stored(disturb.victim) == !held, "the other neighbor wordline does not count");
  }
  hb_fault far_disturb;
  far_disturb.kind = hb_fault_kind::disturb;
  far_disturb.victim = {41, 17};
  far_disturb.aggressor = {43, 0};
  far_disturb.count = 5;
  check(rejects(cfg, far_disturb), "disturb victim two wordlines away is rejected");
  far_disturb.aggressor = {42, 0};
  far_disturb.count = 0;
  check(rejects(cfg, far_disturb), "disturb count 0 is rejected");
  far_disturb.count = 65536;
  check(rejects(cfg, far_disturb), "disturb count 65,536 is rejected");

  // Retention: decays after exactly T cycles without a write, reads do not refresh
  for (int value = 0; value < 2; ++value) {
    hb_mem_model memory(cfg, 2, 2);
    hb_cell cell = {7, hb_bitline(cfg, 3, 0)};
    hb_fault retention;
    retention.kind = hb_fault_kind::retention;
    retention.victim = cell;
    retention.value = value;
    retention.count = 100;
    memory.inject(retention);
    uint32_t pin = memory.pin_address(7, 0);
    int held = !value;
    memory.write(pin, (held ^ memory.twist(cell.row, cell.col)) ? ones : hb_word());
    memory.tick(50);
    bool early = pin_value(memory, cell) == held && memory.read(pin).bit(3) == held;
    memory.tick(49);
    early = early && memory.read(pin).bit(3) == held;
    memory.tick(1);
    bool late = memory.stored(cell) == value || memory.read(pin).bit(3) != held;
    check(early && late && memory.stored(cell) == value,
          "retention to " + std::to_string(value) + " after exactly 100 cycles");
    memory.write(pin, (held ^ memory.twist(cell.row, cell.col)) ? ones : hb_word());
    memory.tick(99);
    check(memory.read(pin).bit(3) == held, "a write restarts the retention time");
  }
}

// Every algorithm finds every fault of the classes the documents assign it, on every
// memory of up to 1,024 words of both builds

static void test_class_claims() {
  enum { saf = 1, tf = 2, adf = 4, cfin = 8, cfid = 16, npsf = 128, dist = 256, ret = 512 };
  struct row {
    int alg;
    int claimed;
    int program;
  };
  const row rows[] = {
      {HB_ALG_MATS, saf, 0},
      {HB_ALG_MATSP, saf | adf, 0},
      {HB_ALG_MATSPP, saf | tf | adf, 0},
      {HB_ALG_MARCHX, saf | tf | adf | cfin, 0},
      {HB_ALG_MARCHCM, saf | tf | adf | cfin | cfid, 0},
      {HB_ALG_MARCHC, saf | tf | adf, 0},
      {HB_ALG_MARCHA, saf | adf | cfin | cfid, 0},
      {HB_ALG_MARCHB, saf | tf | adf | cfin | cfid, 0},
      {HB_ALG_PROC1, saf | tf | adf | cfin | cfid, 0},
      {HB_ALG_DISTURB, dist, 0},
      {HB_ALG_USER, saf | tf | adf | cfin | cfid, 1},
      {HB_ALG_USER, saf | ret, 2},
      {HB_ALG_USER, saf | ret, 3},
  };
  const uint32_t hammer = 8;
  for (const build_entry& entry : builds()) {
    if (std::string(entry.name) == "large8") continue;
    for (const row& r : rows) {
      int tried = 0;
      int missed = 0;
      for (int m = 0; m < static_cast<int>(entry.mems.size()); ++m) {
        const hb_mem_cfg& cfg = entry.mems[m];
        if (cfg.depth > 1024) continue;
        hb_ref_model model(entry.build, entry.mems);
        model.param_write(2, hammer);
        uint64_t retention = 8ull * 1024;
        model.param_write(3, static_cast<uint32_t>(retention));
        if (r.program == 1) {
          const int ops[6][2] = {{0, -1}, {2, 1}, {3, 0}, {2, 1}, {3, 0}, {2, -1}};
          const int dirs[6] = {0, 0, 0, 1, 1, 0};
          for (int k = 0; k < 6; ++k) {
            hb_element e;
            e.nops = ops[k][1] < 0 ? 1 : 2;
            e.op_kind[0] = ops[k][0] >> 1;
            e.op_inv[0] = ops[k][0] & 1;
            if (ops[k][1] >= 0) {
              e.op_kind[1] = ops[k][1] >> 1;
              e.op_inv[1] = ops[k][1] & 1;
            }
            e.dir = dirs[k];
            e.order = 1;
            e.end = k == 5;
            model.prog_write(k, e.encode());
          }
        } else if (r.program >= 2) {
          int order = r.program == 3;
          model.prog_write(0, with(element({0}), order ? [](hb_element& e) { e.order = 1; }
                                                       : [](hb_element&) {}));
          model.prog_write(1, with(element({2, 1}), order ? [](hb_element& e) {
            e.order = 1;
            e.pause = 3;
          } : [](hb_element& e) { e.pause = 3; }));
          model.prog_write(2, with(element({3}), order ? [](hb_element& e) {
            e.order = 1;
            e.pause = 3;
            e.end = 1;
          } : [](hb_element& e) {
            e.pause = 3;
            e.end = 1;
          }));
        }
        hb_class_limits limits;
        limits.disturb_limit = hammer;
        limits.retention_time = retention;
        hb_mem_model memory(cfg, entry.build.spare_rows, entry.build.spare_cols);
        for (int c = 0; c < HB_FAULT_CLASSES; ++c) {
          if (!(r.claimed >> c & 1)) continue;
          std::vector<hb_fault> faults =
              hb_class_faults(cfg, static_cast<hb_fault_class>(c), "lantern", 8, limits);
          for (size_t f = 0; f < faults.size(); ++f) {
            ++tried;
            if (!detects(model, m, r.alg, memory, faults[f], 77 + f)) {
              ++missed;
              std::printf("  ALG %d program %d misses %s on %s\n", r.alg, r.program,
                          faults[f].label.c_str(), where(entry, m).c_str());
            }
          }
        }
      }
      check(tried > 0 && missed == 0,
            std::string(entry.name) + ": ALG " + std::to_string(r.alg) + " program " +
                std::to_string(r.program) + " finds every fault of its classes (" +
                std::to_string(tried) + " tried)");
    }
  }

  // Class lists are deterministic, inside the main array and of the named kinds
  const hb_mem_cfg& cfg = hb_cfg_large::mems[13];
  hb_class_limits limits;
  bool stable = true;
  bool inside = true;
  for (int c = 0; c < HB_FAULT_CLASSES; ++c) {
    std::vector<hb_fault> one =
        hb_class_faults(cfg, static_cast<hb_fault_class>(c), "a", 24, limits);
    std::vector<hb_fault> two =
        hb_class_faults(cfg, static_cast<hb_fault_class>(c), "a", 24, limits);
    stable = stable && one.size() == 24 && two.size() == 24;
    for (size_t k = 0; k < one.size() && k < two.size(); ++k) {
      stable = stable && one[k].label == two[k].label;
      bool decoder = one[k].kind == hb_fault_kind::decoder_no_access ||
                     one[k].kind == hb_fault_kind::decoder_many_to_one ||
                     one[k].kind == hb_fault_kind::decoder_one_to_many;
      if (!decoder) inside = inside && one[k].victim.row < cfg.rows &&
                             one[k].victim.col < cfg.width * cfg.cmux;
      hb_mem_model memory(cfg, 2, 2);
      try {
        memory.inject(one[k]);
      } catch (const std::exception&) {
        inside = false;
      }
    }
  }
  check(stable, "class lists are deterministic and full");
  check(inside, "class faults lie in the main array and inject");
}

// Repair register and spares

static void test_repair() {
  const hb_mem_cfg& cfg = hb_cfg_large::mems[0];
  hb_mem_model memory(cfg, 2, 2);
  check(memory.repair_length() == 22, "large mem 0 repair register is 22 bits");
  memory.set_spare_row(0, true, 5);
  memory.set_spare_col(1, true, 7);
  uint64_t bits = memory.repair_bits();
  check(bits == (0x45ull | (7ull << 18) | (1ull << 21)), "repair register layout");

  hb_mem_model copy(cfg, 2, 2);
  copy.set_repair_bits(bits);
  check(copy.repair_bits() == bits && copy.spare_row(0).valid && copy.spare_row(0).target == 5 &&
            copy.spare_col(1).valid && copy.spare_col(1).target == 7 && !copy.spare_row(1).valid,
        "repair register round trip");

  uint64_t state = 12345;
  bool random_trip = true;
  for (int k = 0; k < 200; ++k) {
    state = state * 6364136223846793005ull + 1442695040888963407ull;
    uint64_t value = (state >> 20) & ((1ull << 22) - 1);
    copy.set_repair_bits(value);
    random_trip = random_trip && copy.repair_bits() == value;
  }
  check(random_trip, "random repair words round trip");

  hb_mem_model small(hb_cfg_small::mems[2], 1, 0);
  check(small.repair_length() == 8, "small mem 2 repair register is 8 bits");

  // Spares take over the faulty row and bit, and their own faults show up
  hb_ref_model model(hb_cfg_large::build, table(hb_cfg_large::mems));
  const int m = 2;
  const hb_mem_cfg& mem = hb_cfg_large::mems[m];
  hb_mem_model target(mem, 2, 2);
  std::vector<hb_mem_model*> memories(model.memories(), nullptr);
  memories[m] = &target;
  auto run = [&]() {
    target.randomize(77);
    return model.run(single(model, m, HB_ALG_MARCHCM), memories).mems[m].fail;
  };

  uint32_t pin = 0x123;
  int logical_row = static_cast<int>(pin >> mem.caw);
  hb_cell cell = target.cell_of(pin, 9);
  hb_fault stuck;
  stuck.kind = hb_fault_kind::stuck_at;
  stuck.victim = cell;
  stuck.value = 1;
  target.inject(stuck);
  check(run(), "stuck cell fails before repair");
  target.set_spare_row(0, true, logical_row);
  check(!run(), "spare row repairs it");
  target.set_spare_row(0, false, 0);
  target.set_spare_col(0, true, 9);
  check(!run(), "spare column repairs it");

  // Column wins over row, higher-numbered spare wins
  target.set_spare_row(0, true, logical_row);
  hb_fault spare_cell = stuck;
  spare_cell.victim = target.cell_of(pin, 9);
  check(spare_cell.victim.row == mem.rows && spare_cell.victim.col >= mem.width * mem.cmux,
        "column wins where a spare row and column cross");
  target.set_spare_col(0, false, 0);
  hb_fault in_row0 = stuck;
  in_row0.victim = target.cell_of(pin, 9);
  target.inject(in_row0);
  check(run(), "fault in the used spare row shows at its target");
  target.set_spare_row(1, true, logical_row);
  check(!run(), "higher-numbered spare row takes over");
  check(target.cell_of(pin, 0).row == mem.rows + 1, "spare row 1 selected");

  hb_fault spare_decoder;
  spare_decoder.kind = hb_fault_kind::decoder_no_access;
  spare_decoder.victim = {mem.rows + 1, -1};
  target.inject(spare_decoder);
  check(run(), "decoder fault on a spare wordline is seen through the repair");

  hb_mem_model range(mem, 2, 2);
  range.read(static_cast<uint32_t>(mem.depth));
  check(range.address_errors() == 1, "address at depth is an error");
}

// Repair table, fuse records and the repair chain

static void test_repair_table() {
  hb_repair_entry entry;
  entry.valid = true;
  entry.target = 0x123;
  entry.fused = true;
  check(entry.reg() == 0x30123 && hb_repair_entry::from_reg(0x30123) == entry,
        "REPAIR value of a fused entry");
  check(hb_repair_entry().reg() == 0 && !hb_repair_entry::from_reg(0).valid,
        "an unused entry reads zero");

  // mem 5, spare 2, target 0x1A3: payload 0xD1C5
  hb_fuse_record record;
  record.mem = 5;
  record.spare = 2;
  record.target = 0x1A3;
  uint32_t word0 = 0;
  uint32_t word1 = 0;
  hb_fuse_encode(record, word0, word1);
  check(word0 == 0x0000D1C5 && word1 == 0xC00F2E3A, "hand-computed fuse record");
  hb_fuse_record back;
  check(hb_fuse_decode(word0, word1, back) == hb_fuse_form::good && back.mem == 5 &&
            back.spare == 2 && back.target == 0x1A3,
        "fuse record round trip");
  check(hb_fuse_decode(0, 0, back) == hb_fuse_form::blank, "two zero words are blank");
  check(hb_fuse_decode(word0 | (1u << 20), word1, back) == hb_fuse_form::bad &&
            hb_fuse_decode(word0, word1 | (1u << 25), back) == hb_fuse_form::bad &&
            hb_fuse_decode(word0, word1 & ~(1u << 31), back) == hb_fuse_form::bad &&
            hb_fuse_decode(word0, word1 ^ 1u, back) == hb_fuse_form::bad &&
            hb_fuse_decode(0, 0xC0000000u, back) == hb_fuse_form::bad,
        "malformed records are bad");

  // Load: good, good, malformed, memory out of range, entry already valid, target out
  // of range, blank, and a good record after the blank one
  hb_repair_table table(hb_cfg_large::build, hb_cfg_large::mems, hb_cfg_large::build.nmem);
  std::vector<uint32_t> fuse(hb_cfg_large::build.fuse_words, 0);
  auto put = [&](int index, int mem, int spare, int target) {
    hb_fuse_record fields;
    fields.mem = mem;
    fields.spare = spare;
    fields.target = target;
    hb_fuse_encode(fields, fuse[2 * index], fuse[2 * index + 1]);
  };
  put(0, 0, 0, 5);
  put(1, 1, 2, 7);
  put(2, 3, 1, 4);
  fuse[5] ^= 1u << 3;
  put(3, 32, 0, 1);
  put(4, 0, 0, 9);
  put(5, 4, 1, 1 << hb_cfg_large::mems[4].raw);
  put(7, 6, 0, 2);
  hb_fuse_load load = table.load(fuse);
  check(load.used == 6 && load.bad == 4 && load.loaded == 2 && load.err &&
            load.bad_records == std::vector<int>({2, 3, 4, 5}),
        "fuse load stops at the first blank record and counts the bad ones");
  check(table.entry(0, 0).valid && table.entry(0, 0).target == 5 && table.entry(0, 0).fused &&
            table.entry(1, 2).valid && table.entry(1, 2).target == 7 && !table.entry(3, 1).valid &&
            !table.entry(6, 0).valid && !table.entry(4, 1).valid,
        "fuse load fills exactly the good records' entries");

  hb_repair_table column(hb_cfg_large::build, hb_cfg_large::mems, hb_cfg_large::build.nmem);
  std::fill(fuse.begin(), fuse.end(), 0);
  put(0, 2, 3, hb_cfg_large::mems[2].width - 1);
  put(1, 2, 2, hb_cfg_large::mems[2].width);
  hb_fuse_load columns = column.load(fuse);
  check(columns.used == 2 && columns.bad == 1 && column.entry(2, 3).valid,
        "a column target must be below the width");

  hb_repair_table full(hb_cfg_large::build, hb_cfg_large::mems, hb_cfg_large::build.nmem);
  for (int k = 0; k < full.records(); ++k) put(k, k % 32, (k / 32) % 4, 1);
  hb_fuse_load whole = full.load(fuse);
  check(whole.used == 128 && whole.bad == 0 && whole.loaded == 128 && full.soft_count() == 0,
        "a full fuse array loads every record");

  hb_repair_table small(hb_cfg_small::build, hb_cfg_small::mems, hb_cfg_small::build.nmem);
  std::vector<uint32_t> small_fuse(hb_cfg_small::build.fuse_words, 0);
  hb_fuse_record spare_one;
  spare_one.mem = 2;
  spare_one.spare = 1;
  hb_fuse_encode(spare_one, small_fuse[0], small_fuse[1]);
  hb_fuse_load small_load = small.load(small_fuse);
  check(small_load.bad == 1 && small_load.used == 1, "the small build has only spare 0");

  // Append of three soft entries after two used records
  hb_repair_table soft(hb_cfg_large::build, hb_cfg_large::mems, hb_cfg_large::build.nmem);
  std::fill(fuse.begin(), fuse.end(), 0);
  put(0, 9, 0, 3);
  put(1, 9, 1, 2);
  soft.load(fuse);
  soft.entry(3, 2) = {true, 11, false};
  soft.entry(0, 1) = {true, 40, false};
  soft.entry(3, 0) = {true, 0, false};
  hb_fuse_append plan = soft.plan_append(2);
  bool order = plan.records.size() == 3 && plan.pulses.size() == 66 && plan.used_after == 5 &&
               !plan.err && plan.records[0].mem == 0 && plan.records[1].mem == 3 &&
               plan.records[1].spare == 0 && plan.records[2].spare == 2;
  for (size_t k = 1; k < plan.pulses.size() && order; ++k) {
    const hb_fuse_pulse& a = plan.pulses[k - 1];
    const hb_fuse_pulse& b = plan.pulses[k];
    if (a.record == b.record)
      order = b.word > a.word || (b.word == a.word && b.bit > a.bit);
    else
      order = b.record == a.record + 1 && a.word == 2 * a.record + 1 && a.bit == 31;
  }
  check(order, "append programs records in entry order, each word's bits ascending, commit last");
  check(plan.pulses[20].word == 5 && plan.pulses[20].bit == 30 && plan.pulses[21].bit == 31,
        "the commit field closes each record");
  std::vector<uint32_t> image = hb_repair_table::append_image(fuse, plan);
  hb_repair_table reread(hb_cfg_large::build, hb_cfg_large::mems, hb_cfg_large::build.nmem);
  hb_fuse_load after = reread.load(image);
  soft.apply_append(plan);
  bool same = after.used == 5 && after.bad == 0 && soft.soft_count() == 0;
  for (int m = 0; m < 32 && same; ++m) same = reread.entries(m) == soft.entries(m);
  check(same, "a reload after the append gives the fused table");

  // Cut after every number of pulses: complete records load, the cut one is bad
  bool cuts = true;
  for (size_t done = 0; done <= plan.pulses.size() && cuts; ++done) {
    hb_repair_table cut_table(hb_cfg_large::build, hb_cfg_large::mems, hb_cfg_large::build.nmem);
    hb_fuse_load cut = cut_table.load(hb_repair_table::append_image(fuse, plan, static_cast<long>(done)));
    size_t complete = done / 22;
    bool partial = done % 22 != 0;
    cuts = cut.used == 2 + static_cast<int>(complete) + (partial ? 1 : 0) &&
           cut.bad == (partial ? 1 : 0) && cut.loaded == 2 + static_cast<int>(complete);
    hb_repair_table marked(hb_cfg_large::build, hb_cfg_large::mems, hb_cfg_large::build.nmem);
    marked.entry(0, 1) = {true, 40, false};
    marked.entry(3, 0) = {true, 0, false};
    marked.entry(3, 2) = {true, 11, false};
    marked.apply_append(plan, static_cast<long>(done));
    cuts = cuts && marked.entry(0, 1).fused == (complete >= 1) &&
           marked.entry(3, 0).fused == (complete >= 2) && marked.entry(3, 2).fused == (complete >= 3);
  }
  check(cuts, "an append cut after any pulse reloads as its complete records plus one bad");

  hb_fuse_append crowded = soft.plan_append(hb_cfg_large::build.fuse_words / 2 - 1);
  hb_repair_table room(hb_cfg_large::build, hb_cfg_large::mems, hb_cfg_large::build.nmem);
  room.entry(7, 0) = {true, 1, false};
  room.entry(8, 0) = {true, 2, false};
  hb_fuse_append last = room.plan_append(127);
  check(crowded.records.empty() && !crowded.err && last.records.size() == 1 && last.err &&
            last.used_after == 128,
        "an append with no record left stops with ERR.FUSE");

  // Append walk against the macro's answers
  auto blow_all = [](size_t, int, int) { return hb_fuse_answer(); };
  hb_repair_table walk(hb_cfg_large::build, hb_cfg_large::mems, hb_cfg_large::build.nmem);
  walk.entry(0, 1) = {true, 40, false};
  walk.entry(3, 0) = {true, 0, false};
  walk.entry(3, 2) = {true, 11, false};
  std::vector<uint32_t> walked(fuse.size(), 0);
  std::copy(fuse.begin(), fuse.begin() + 4, walked.begin());
  hb_fuse_append ideal = walk.append(walked, 2, blow_all);
  bool alike = ideal.pulses.size() == plan.pulses.size() && ideal.used_after == 5 && !ideal.err &&
               ideal.fused == 3 && walk.soft_count() == 0 && walked == image;
  for (size_t k = 0; k < ideal.pulses.size() && alike; ++k)
    alike = ideal.pulses[k].word == plan.pulses[k].word &&
            ideal.pulses[k].bit == plan.pulses[k].bit;
  check(alike, "an append over a sound macro programs the planned pulses and fuses every entry");

  // Record 0 of the small build: mem 1, spare row 0 on row 0, word 0 bit 0 stays blank
  hb_repair_table weak(hb_cfg_small::build, hb_cfg_small::mems, hb_cfg_small::build.nmem);
  std::vector<uint32_t> weak_fuse(hb_cfg_small::build.fuse_words, 0);
  weak.entry(1, 0) = {true, 0, false};
  auto bit0_blank = [](size_t, int word, int bit) {
    hb_fuse_answer answer;
    if (word == 0 && bit == 0) answer.effect = hb_fuse_effect::stay_blank;
    return answer;
  };
  hb_fuse_append blank_run = weak.append(weak_fuse, 0, bit0_blank);
  check(blank_run.err && blank_run.used_after == 0 && blank_run.pulses.size() == 1 &&
            blank_run.reads == std::vector<int>({0}) && weak.soft_count() == 1 &&
            weak_fuse == std::vector<uint32_t>(weak_fuse.size(), 0),
        "a record whose only pulsed bit stayed blank stays free");
  weak.entry(3, 0) = {true, 5, false};
  hb_fuse_append retry = weak.append(weak_fuse, 0, blow_all);
  hb_repair_table weak_reload(hb_cfg_small::build, hb_cfg_small::mems, hb_cfg_small::build.nmem);
  hb_fuse_load weak_load = weak_reload.load(weak_fuse);
  check(!retry.err && retry.used_after == 2 && retry.fused == 2 && weak_load.used == 2 &&
            weak_load.bad == 0 && weak_reload.entry(1, 0).fused && weak_reload.entry(3, 0).fused,
        "the next append starts again at the free record and both entries reload");

  // Zero payload: word 2k has no pulse and reads back 0, and word 2k+1 decides
  hb_repair_table zero(hb_cfg_large::build, hb_cfg_large::mems, hb_cfg_large::build.nmem);
  std::vector<uint32_t> zero_fuse(hb_cfg_large::build.fuse_words, 0);
  zero.entry(0, 0) = {true, 0, false};
  auto odd_blank = [](size_t, int word, int bit) {
    hb_fuse_answer answer;
    if (word == 1 && bit < 30) answer.effect = hb_fuse_effect::stay_blank;
    return answer;
  };
  hb_fuse_append zero_run = zero.append(zero_fuse, 0, odd_blank);
  check(zero_run.err && zero_run.used_after == 0 && zero_run.pulses.size() == 20 &&
            zero_run.pulses[0].word == 1 && zero_run.reads == std::vector<int>({0, 1}) &&
            zero.soft_count() == 1,
        "a zero payload whose word 2k+1 bits all stay blank leaves the record free");
  hb_fuse_append zero_ok = zero.append(zero_fuse, 0, blow_all);
  check(!zero_ok.err && zero_ok.used_after == 1 && zero_ok.pulses.size() == 22 &&
            zero_fuse[0] == 0 && zero_fuse[1] == 0xC00FFFFFu && zero.soft_count() == 0,
        "a zero payload programs word 2k+1 only");

  // Time-out before any read-back, then a late bit that leaves the free record non-blank
  hb_repair_table slow(hb_cfg_large::build, hb_cfg_large::mems, hb_cfg_large::build.nmem);
  std::vector<uint32_t> slow_fuse(hb_cfg_large::build.fuse_words, 0);
  slow.entry(5, 0) = {true, 0x1F, false};
  auto third = [](hb_fuse_effect effect) {
    return [effect](size_t pulse, int, int) {
      hb_fuse_answer answer;
      if (pulse == 2) answer.effect = effect;
      return answer;
    };
  };
  hb_fuse_append stuck = slow.append(slow_fuse, 3, third(hb_fuse_effect::time_out));
  check(stuck.err && stuck.used_after == 3 && stuck.pulses.size() == 3 && stuck.reads.empty() &&
            slow_fuse[6] == 0x5u && slow.soft_count() == 1,
        "a time-out before any read-back leaves the record free");
  std::fill(slow_fuse.begin(), slow_fuse.end(), 0);
  slow.entry(2, 0) = {true, 7, false};
  hb_fuse_append late = slow.append(slow_fuse, 3, third(hb_fuse_effect::blow_late));
  bool late_ok = late.err && late.used_after == 3 && slow_fuse[6] == 0x182u;
  slow.entry(2, 0) = {false, 0, false};
  hb_fuse_append over = slow.append(slow_fuse, 3, blow_all);
  check(late_ok && over.err && over.used_after == 4 && over.reads == std::vector<int>({6}) &&
            slow.entry(5, 0).valid && !slow.entry(5, 0).fused,
        "a late bit leaves a free record non-blank, and the next append over it stops used");

  // Chain: sum of LEN over the small build is 64 bits
  hb_repair_table chain(hb_cfg_small::build, hb_cfg_small::mems, hb_cfg_small::build.nmem);
  check(chain.chain_length() == 64 && chain.repair_length(7) == 7, "small build chain length");
  chain.entry(7, 0) = {true, 0x15, false};
  chain.entry(0, 0) = {true, 0x1FF, false};
  std::vector<uint8_t> stream = chain.chain_stream();
  std::vector<uint8_t> head(stream.begin(), stream.begin() + 7);
  std::vector<uint8_t> tail(stream.end() - 10, stream.end());
  check(head == std::vector<uint8_t>({1, 0, 1, 0, 1, 0, 1}) && tail == std::vector<uint8_t>(10, 1),
        "chain stream starts with bit 0 of the last memory and ends with the top bit of memory 0");

  // Shift the stream through every memory's port as the specification defines it
  for (const build_entry& entry_build : builds()) {
    hb_repair_table shifted(entry_build.build, entry_build.mems);
    uint64_t state = 99;
    for (int m = 0; m < shifted.memories(); ++m)
      for (int s = 0; s < shifted.spares(); ++s) {
        state = state * 6364136223846793005ull + 1442695040888963407ull;
        if ((state >> 60) & 1) continue;
        int limit = shifted.is_row(s) ? 1 << entry_build.mems[m].raw : entry_build.mems[m].width;
        shifted.entry(m, s) = {true, static_cast<int>((state >> 20) % limit), false};
      }
    std::vector<std::vector<uint8_t>> registers;
    for (int m = 0; m < shifted.memories(); ++m) registers.emplace_back(shifted.repair_length(m), 0);
    for (uint8_t bit : shifted.chain_stream()) {
      uint8_t carry = bit;
      for (auto& reg : registers) {
        uint8_t out = reg[0];
        reg.erase(reg.begin());
        reg.push_back(carry);
        carry = out;
      }
    }
    bool match = true;
    for (int m = 0; m < shifted.memories(); ++m) {
      uint64_t bits = 0;
      for (size_t k = 0; k < registers[m].size(); ++k) bits |= static_cast<uint64_t>(registers[m][k]) << k;
      hb_mem_model memory(entry_build.mems[m], entry_build.build.spare_rows, entry_build.build.spare_cols);
      shifted.apply(m, memory);
      match = match && bits == shifted.repair_bits(m) && memory.repair_bits() == bits;
    }
    check(match, std::string("chain stream lands in every repair register, ") + entry_build.name);
  }
}

// Spare allocation

namespace {

hb_fault stuck_cell(int row, int col, int value) {
  hb_fault fault;
  fault.kind = hb_fault_kind::stuck_at;
  fault.victim = {row, col};
  fault.value = value;
  return fault;
}

hb_fault dead_wordline(int row) {
  hb_fault fault;
  fault.kind = hb_fault_kind::decoder_no_access;
  fault.victim = {row, -1};
  fault.aggressor = {row, -1};
  return fault;
}

// Every cover of a pass by every choice of free spares, checked on the whole memory
struct brute_search {
  const hb_repair_alloc& alloc;
  const hb_mem_model& memory;
  int spares;
  int spare_rows;
  bool too_big = false;
  std::map<std::string, bool> seen;
  hb_spare_records records;

  bool solve(const hb_spare_set& entries, int pass) {
    std::string key = std::to_string(pass) + ":";
    for (const hb_repair_entry& e : entries) key += e.valid ? std::to_string(e.target) + "," : "-,";
    auto found = seen.find(key);
    if (found != seen.end()) return found->second;
    bool result = search(entries, pass);
    seen[key] = result;
    return result;
  }

  bool search(const hb_spare_set& entries, int pass) {
    std::vector<hb_fail_cell> cells = alloc.check(memory, entries).cells;
    if (cells.empty()) return true;
    if (pass > spares) return false;
    std::vector<int> free;
    int free_rows = 0;
    for (int s = 0; s < spares; ++s) {
      if (entries[s].valid) continue;
      free.push_back(s);
      free_rows += s < spare_rows;
    }
    int free_cols = static_cast<int>(free.size()) - free_rows;

    // A row with more failing bits than free columns can only take a row, and a bit
    // failing in more rows than free rows only a column
    std::map<int, int> bits_in_row;
    std::map<int, int> rows_in_bit;
    for (const hb_fail_cell& cell : cells) {
      bits_in_row[cell.row]++;
      rows_in_bit[cell.bit]++;
    }
    std::set<int> rows;
    std::set<int> bits;
    for (const hb_fail_cell& cell : cells) {
      if (rows_in_bit[cell.bit] <= free_rows) rows.insert(cell.row);
      if (bits_in_row[cell.row] <= free_cols) bits.insert(cell.bit);
    }
    // Spares that hide the recorded positions of others
    for (int s = 0; s < spares; ++s) {
      if (s >= static_cast<int>(records.size())) break;
      for (int k = 0; k < records[s].count; ++k) (s < spare_rows ? bits : rows).insert(records[s].pos[k]);
    }
    if (rows.size() > 8 || bits.size() > 8) {
      too_big = true;
      return false;
    }
    std::vector<std::vector<int>> options;
    for (int s : free) {
      std::vector<int> choice = {-1};
      for (int value : s < spare_rows ? rows : bits) choice.push_back(value);
      options.push_back(choice);
    }
    std::vector<size_t> pick(free.size(), 0);
    while (true) {
      size_t k = 0;
      while (k < pick.size() && ++pick[k] == options[k].size()) pick[k++] = 0;
      if (k == pick.size()) break;
      hb_spare_set trial = entries;
      std::vector<bool> fresh(spares, false);
      for (size_t n = 0; n < free.size(); ++n) {
        if (options[n][pick[n]] < 0) continue;
        trial[free[n]] = {true, options[n][pick[n]], false};
        fresh[free[n]] = true;
      }
      bool covered = true;
      for (const hb_fail_cell& cell : cells)
        covered = covered && hb_covered(trial, fresh, spare_rows, cell);
      if (covered && hb_cover_allowed(trial, fresh, spare_rows, records) && solve(trial, pass + 1)) return true;
    }
    return false;
  }
};

}  // namespace

static void test_allocation() {
  hb_ref_model model(hb_cfg_large::build, table(hb_cfg_large::mems));
  const int m = 2;
  const hb_mem_cfg& cfg = hb_cfg_large::mems[m];
  hb_repair_alloc alloc(model, m);
  hb_spare_set none(4);
  int main_cols = cfg.width * cfg.cmux;

  // Cover rule
  hb_spare_set cover(4);
  cover[0] = {true, 12, false};
  cover[2] = {true, 3, false};
  cover[3] = {true, 3, false};
  check(hb_covered(cover, {true, false, false, true}, 2, {12, 5}) &&
            !hb_covered(cover, {true, false, true, false}, 2, {12, 3}) &&
            hb_covered(cover, {false, false, false, true}, 2, {12, 3}) &&
            !hb_covered(cover, {true, false, false, false}, 2, {12, 3}),
        "cover rule: the higher spare column wins, a spare row yields to any column on its bit");

  // One stuck cell takes one spare
  hb_mem_model memory(cfg, 2, 2);
  memory.randomize(5);
  hb_cell cell = memory.cell_of(0x123, 9);
  memory.inject(stuck_cell(cell.row, cell.col, 1));
  hb_alloc_result one = alloc.solve(memory, none);
  check(one.failing && one.repairable && one.added == 1 && alloc.check(memory, one.entries).pass &&
            one.first_cells == std::vector<hb_fail_cell>({{0x123 >> cfg.caw, 9}}),
        "one stuck cell: one fail cell, one spare");

  // Three dead wordlines need three spare rows
  hb_mem_model rows(cfg, 2, 2);
  for (int row : {3, 40, 77}) rows.inject(dead_wordline(row));
  hb_alloc_result three = alloc.solve(rows, none);
  check(three.failing && !three.repairable, "three dead wordlines are unrepairable");
  rows.clear_faults();
  for (int row : {3, 40}) rows.inject(dead_wordline(row));
  rows.inject(stuck_cell(60, hb_bitline(cfg, 4, 2), 0));
  rows.inject(stuck_cell(61, hb_bitline(cfg, 4, 5), 1));
  rows.inject(stuck_cell(10, hb_bitline(cfg, 11, 0), 1));
  hb_alloc_result mixed = alloc.solve(rows, none);
  check(mixed.repairable && mixed.added == 4 && alloc.check(rows, mixed.entries).pass,
        "two dead wordlines and cells on two bits take every spare");

  // A broken spare row is replaced by the other one on the same target
  hb_mem_model spare(cfg, 2, 2);
  spare.inject(dead_wordline(20));
  spare.inject(dead_wordline(cfg.rows));
  hb_alloc_result swap = alloc.solve(spare, none);
  check(swap.repairable && swap.entries[1].valid && alloc.check(spare, swap.entries).pass,
        "a dead spare row 0 leaves spare row 1");
  spare.inject(stuck_cell(cfg.rows + 1, hb_bitline(cfg, 6, 0), 1));
  hb_alloc_result patched = alloc.solve(spare, none);
  check(patched.repairable && patched.passes >= 2 && alloc.check(spare, patched.entries).pass &&
            ((patched.entries[2].valid && patched.entries[2].target == 6) ||
             (patched.entries[3].valid && patched.entries[3].target == 6)),
        "a stuck cell in the only good spare row takes a spare column on its bit");

  // Old spare columns: a faulty one is covered only by a higher column on its bit
  hb_mem_model old_col(cfg, 2, 2);
  old_col.inject(stuck_cell(7, main_cols + 3, 1));
  hb_spare_set old(4);
  old[2] = {true, 5, true};
  int pin_row = static_cast<int>(hb_scramble(cfg, (7u << cfg.caw) | 3) >> cfg.caw);
  hb_alloc_result higher = alloc.solve(old_col, old);
  check(higher.failing && higher.repairable && higher.entries[2] == old[2] && higher.entries[3].valid &&
            higher.entries[3].target == 5 && !higher.entries[0].valid && !higher.entries[1].valid &&
            higher.first_cells == std::vector<hb_fail_cell>({{pin_row, 5}}),
        "a stuck cell in old spare column 0 is covered by spare column 1");
  hb_mem_model top_col(cfg, 2, 2);
  top_col.inject(stuck_cell(7, main_cols + cfg.cmux + 3, 1));
  hb_spare_set top(4);
  top[3] = {true, 5, true};
  hb_alloc_result blocked = alloc.solve(top_col, top);
  check(blocked.failing && !blocked.repairable,
        "a stuck cell in old spare column 1 has no cover, although both spare rows are free");

  // Restricted passes against whole-memory runs, and the search against every choice
  int agree = 0;
  int compared = 0;
  int brute_runs = 0;
  int brute_agree = 0;
  int brute_recorded = 0;
  for (const build_entry& entry : builds()) {
    if (std::string(entry.name) == "large8") continue;
    hb_ref_model build_model(entry.build, entry.mems);
    int spares = entry.build.spare_rows + entry.build.spare_cols;
    for (int mem = 0; mem < static_cast<int>(entry.mems.size()); ++mem) {
      if (entry.mems[mem].depth > 1024) continue;
      hb_repair_alloc build_alloc(build_model, mem);
      for (int k = 0; k < 6; ++k) {
        std::string name = std::string(entry.name) + ".self." + std::to_string(k) + ".m" + std::to_string(mem);
        hb_fault_map map = hb_repair_map(entry.mems[mem], entry.build.spare_rows, entry.build.spare_cols, name);
        hb_mem_model target(entry.mems[mem], entry.build.spare_rows, entry.build.spare_cols);
        target.randomize(k + 17 * mem);
        for (const hb_fault& fault : map.faults) target.inject(fault);
        hb_alloc_result result = build_alloc.solve(target, hb_spare_set(spares));

        std::vector<hb_spare_set> trials = {hb_spare_set(spares), result.entries};
        for (const hb_spare_set& trial : trials) {
          compared++;
          agree += build_alloc.fail_cells(target, trial) == build_alloc.check(target, trial).cells;
        }
        if (result.repairable) {
          compared++;
          agree += build_alloc.check(target, result.entries).pass;
        }

        brute_search brute{build_alloc, target, spares, entry.build.spare_rows};
        brute.records = build_alloc.spare_test(target, hb_spare_set(spares));
        bool found = brute.solve(hb_spare_set(spares), 1);
        if (brute.too_big) continue;
        brute_runs++;
        for (const hb_spare_record& record : brute.records)
          if (!record.clean()) {
            brute_recorded++;
            break;
          }
        brute_agree += found == result.repairable;
        if (found != result.repairable)
          std::printf("FAIL allocator says %d, every choice says %d on %s (%s)\n", result.repairable,
                      found, name.c_str(), map.recipe.c_str());
      }
    }
  }
  check(compared > 300 && agree == compared,
        "restricted passes give the whole memory's fail cells, and solutions pass (" +
            std::to_string(agree) + " of " + std::to_string(compared) + ")");
  std::printf("INFO  allocator against every choice of spares on %d maps (%d with recorded spare "
              "fails), against whole-memory runs on %d passes\n", brute_runs, brute_recorded, compared);
  check(brute_runs > 100 && brute_agree == brute_runs,
        "allocator agrees with trying every choice of spares (" + std::to_string(brute_agree) +
            " of " + std::to_string(brute_runs) + ")");
}

// Spare test

namespace {

hb_spare_record record_of(std::initializer_list<int> positions, bool more = false) {
  hb_spare_record record;
  record.tested = true;
  for (int position : positions) record.pos[record.count++] = position;
  record.more = more;
  return record;
}

bool holds(const hb_spare_set& entries, int spare, int target) {
  return entries[spare].valid && entries[spare].target == target;
}

// The spare test through a whole-memory March C- of the reference model, for comparison
// with the allocator's restricted passes
hb_spare_records full_spare_test(const hb_ref_model& model, int mem, const hb_mem_model& memory,
                                 const hb_spare_set& table) {
  const hb_build_cfg& build = model.build();
  hb_spare_test test(model.mem(mem), build.spare_rows, build.spare_cols, table);
  hb_mem_model work(memory);
  for (int image = 1; image <= 2; ++image) {
    if (!test.has_image(image)) continue;
    hb_apply_spares(test.image(image), build.spare_rows, work);
    hb_run_cfg run_cfg = model.default_run_cfg();
    run_cfg.alg = HB_ALG_MARCHCM;
    run_cfg.mem_en = 1u << mem;
    run_cfg.max_fails = 1u << 20;
    std::vector<hb_mem_model*> memories(model.memories(), nullptr);
    memories[mem] = &work;
    hb_run_result run = model.run(run_cfg, memories);
    for (const hb_fail& fail : run.mems[mem].fails) test.fail(image, fail.addr, fail.bits);
  }
  return test.records();
}

}  // namespace

static void test_spare_test() {
  hb_ref_model model(hb_cfg_large::build, table(hb_cfg_large::mems));
  const int m = 0;
  const hb_mem_cfg& cfg = hb_cfg_large::mems[m];
  hb_repair_alloc alloc(model, m);
  hb_spare_set none(4);
  int main_cols = cfg.width * cfg.cmux;

  // Register fields
  hb_spare_record sample = record_of({0x1ABC, 0x0123}, true);
  check(sample.reg() == 0xC1233ABCu && hb_spare_record::from_reg(sample.reg()) == sample &&
            hb_spare_record().reg() == 0 && record_of({}).reg() == 1u << 13,
        "SPARE register fields: POS0, TESTED, POS1, COUNT, MORE");

  // Test targets skip the targets of valid entries of the same kind
  hb_spare_set fused(4);
  fused[1] = {true, 0, true};
  fused[2] = {true, 1, true};
  hb_spare_test targets(cfg, 2, 2, fused);
  hb_spare_set first = targets.image(1);
  hb_spare_set second = targets.image(2);
  check(targets.has_image(1) && targets.has_image(2) && targets.test_target(0) == 1 &&
            targets.test_target(3) == 0 && holds(first, 0, 1) && holds(first, 1, 0) &&
            holds(first, 2, 1) && !first[3].valid && !second[0].valid && holds(second, 1, 0) &&
            holds(second, 2, 1) && holds(second, 3, 0),
        "test targets: lowest free targets of each kind, valid entries kept, one kind per image");
  check(!targets.records()[1].tested && !targets.records()[2].tested && targets.records()[0].tested &&
            targets.records()[3].tested,
        "only free spares are tested");
  hb_spare_set full(4);
  for (int s = 0; s < 4; ++s) full[s] = {true, s, true};
  hb_spare_test no_image(cfg, 2, 2, full);
  check(!no_image.has_image(1) && !no_image.has_image(2), "a memory without free spares has no image");
  hb_spare_set rows_only(4);
  rows_only[2] = {true, 4, true};
  rows_only[3] = {true, 5, true};
  hb_spare_test only_rows(cfg, 2, 2, rows_only);
  check(only_rows.has_image(1) && !only_rows.has_image(2), "no image 2 without a free spare column");

  // Entry compare of the REPAIR window
  hb_spare_set stale = rows_only;
  stale[0].target = 7;
  hb_spare_set refused = rows_only;
  refused[3].fused = false;
  hb_spare_set marked = rows_only;
  marked[1].fused = true;
  check(hb_same_entries(rows_only, stale) && !hb_same_entries(rows_only, refused) &&
            !hb_same_entries(rows_only, marked) && !hb_same_entries(rows_only, full) &&
            !hb_same_entries(rows_only, hb_spare_set(3)),
        "entry compare: targets of invalid entries ignored, fused and valid always compared");

  // Recording: order first seen, each position once, capacity the other kind's count
  hb_spare_test record(cfg, 2, 2, rows_only);
  hb_word bits;
  bits.set_bit(6, true);
  bits.set_bit(4, true);
  bits.set_bit(2, true);
  record.fail(1, 1u << cfg.caw, bits);
  hb_word one;
  one.set_bit(7, true);
  record.fail(1, 0, one);
  record.fail(1, 0, one);
  record.fail(1, 9u << cfg.caw, one);
  check(record.records()[0] == record_of({7}) && record.records()[1] == record_of({2, 6}),
        "spare row records: bits under a valid column skipped, ascending in a word");
  hb_word zero;
  zero.set_bit(0, true);
  record.fail(1, 1u << cfg.caw, zero);
  record.fail(1, 1u << cfg.caw, bits);
  check(record.records()[0] == record_of({7}) && record.records()[1] == record_of({2, 6}, true),
        "spare row records: MORE at a third bit");
  hb_spare_test columns(cfg, 2, 2, none);
  for (int row : {9, 3, 9, 12}) columns.fail(2, static_cast<uint32_t>(row) << cfg.caw, one);
  hb_word low;
  low.set_bit(0, true);
  columns.fail(2, 30u << cfg.caw, low);
  columns.fail(2, 30u << cfg.caw, low);
  columns.fail(1, 9u << cfg.caw, low);
  check(columns.records()[2] == record_of({30}) && columns.records()[3].clean() &&
            columns.records()[0].clean(),
        "spare column records: only the column's test bit, each row once, image 1 fails elsewhere");
  columns.fail(2, 31u << cfg.caw, low);
  columns.fail(2, 32u << cfg.caw, low);
  check(columns.records()[2] == record_of({30, 31}, true), "spare column records: MORE past two rows");
  const hb_mem_cfg& narrow = hb_cfg_small::mems[0];
  hb_spare_test small(narrow, 1, 0, hb_spare_set(1));
  small.fail(1, 0, one);
  check(!small.has_image(2) && small.records()[0] == record_of({}, true),
        "small build: any fail of the spare row sets MORE");

  // Cover rule by hand
  hb_spare_records recorded(4);
  recorded[0] = record_of({3});
  recorded[2] = record_of({5});
  hb_spare_set cover(4);
  cover[0] = {true, 9, false};
  check(!hb_cover_allowed(cover, {true, false, false, false}, 2, recorded),
        "spare row with recorded bit 3 needs a column on bit 3");
  cover[3] = {true, 3, false};
  check(hb_cover_allowed(cover, {true, false, false, true}, 2, recorded) &&
            hb_cover_allowed(cover, {true, false, false, false}, 2, recorded),
        "a new or a valid column on bit 3 hides it");

  // Spare row 1 was valid at the spare test, so it has no TESTED bit
  hb_spare_set column(4);
  column[2] = {true, 6, false};
  check(!hb_cover_allowed(column, {false, false, true, false}, 2, recorded),
        "spare column with recorded row 5 needs a spare row on row 5");
  column[1] = {true, 5, false};
  check(!hb_cover_allowed(column, {false, false, true, false}, 2, recorded),
        "a spare row valid at the test on row 5 does not hide it, the access reaches the tested wordline");
  column[0] = {true, 5, false};
  check(!hb_cover_allowed(column, {true, false, true, false}, 2, recorded),
        "a new spare row below a spare row valid at the test on row 5 does not hide it");

  // Both spare rows free at the test
  hb_spare_records free_rows = recorded;
  free_rows[1] = record_of({});
  hb_spare_set upper(4);
  upper[2] = {true, 6, false};
  upper[1] = {true, 5, false};
  check(hb_cover_allowed(upper, {false, true, true, false}, 2, free_rows) &&
            hb_cover_allowed(upper, {false, false, true, false}, 2, free_rows),
        "a spare row free at the test on row 5 hides it, new or from an earlier pass");

  // Pass 1 gives spare row 0 on row 5, the retest gives spare column 1 whose record holds row 5
  hb_spare_records retest_records(4);
  retest_records[0] = record_of({});
  retest_records[1] = record_of({});
  retest_records[2] = record_of({5});
  retest_records[3] = record_of({5});
  hb_spare_set first_pass(4);
  first_pass[0] = {true, 5, false};
  first_pass[2] = {true, 2, false};
  check(hb_cover_allowed(first_pass, {true, false, true, false}, 2, retest_records),
        "pass 1: spare row 0 on row 5 hides row 5 for spare column 0");
  hb_spare_set second_pass = first_pass;
  second_pass[3] = {true, 2, false};
  check(hb_cover_allowed(second_pass, {false, false, false, true}, 2, retest_records),
        "retest: spare column 1 may take bit 2, its row 5 is held by spare row 0 of pass 1");
  hb_spare_set moved = second_pass;
  moved[0] = {true, 8, false};
  check(!hb_cover_allowed(moved, {false, false, false, true}, 2, retest_records),
        "retest: spare column 1 is refused when no spare row holds row 5");

  // Priority: a TESTED spare row below one valid at the test does not hide
  hb_spare_records ranked(4);
  ranked[0] = record_of({});
  ranked[2] = record_of({5});
  hb_spare_set below(4);
  below[1] = {true, 5, true};
  below[0] = {true, 5, false};
  below[2] = {true, 6, false};
  check(!hb_cover_allowed(below, {true, false, true, false}, 2, ranked) &&
            !hb_cover_allowed(below, {false, false, true, false}, 2, ranked),
        "spare row 0 free at the test, below spare row 1 valid at the test on row 5, does not hide it");
  check(!hb_position_hidden(below, 2, ranked, 2, 5) && hb_position_hidden(below, 2, ranked, 0, 6) &&
            !hb_position_hidden(below, 2, ranked, 0, 7),
        "position rule: row 5 held by an untested winner, bit 6 held by a column, bit 7 open");
  hb_spare_records ranked_up(4);
  ranked_up[1] = record_of({});
  ranked_up[2] = record_of({5});
  hb_spare_set above(4);
  above[0] = {true, 5, true};
  above[1] = {true, 5, false};
  above[2] = {true, 6, false};
  check(hb_cover_allowed(above, {false, true, true, false}, 2, ranked_up),
        "spare row 1 free at the test, above spare row 0 valid at the test on row 5, hides it");

  // No spare test, no records, nothing to hide
  check(hb_cover_allowed(column, {true, false, true, false}, 2, hb_spare_records()),
        "a memory without records takes any cover");

  hb_spare_records blocked(4);
  blocked[3] = record_of({1, 2}, true);
  hb_spare_set wide(4);
  wide[3] = {true, 4, false};
  wide[0] = {true, 1, false};
  wide[1] = {true, 2, false};
  check(!hb_cover_allowed(wide, {true, true, false, true}, 2, blocked) &&
            hb_cover_allowed(wide, {true, true, false, false}, 2, blocked),
        "a spare with MORE is never given");

  // Must-repair picks
  hb_spare_records picks(4);
  picks[0] = record_of({3});
  picks[1] = record_of({});
  picks[2] = record_of({1, 2}, true);
  picks[3] = record_of({4});
  hb_spare_set taken(4);
  check(hb_must_repair_pick(taken, picks, 2, true) == 1 && hb_must_repair_pick(taken, picks, 2, false) == 3,
        "must-repair takes the lowest clean spare, else the lowest without MORE");
  taken[1] = {true, 8, false};
  check(hb_must_repair_pick(taken, picks, 2, true) == 0, "then the recorded one");
  taken[3] = {true, 2, false};
  check(hb_must_repair_pick(taken, picks, 2, true) == 0 && hb_must_repair_pick(taken, picks, 2, false) == -1,
        "no spare column left when the free one has MORE");

  // AR-3: a dead wordline and a column. Image 2 sees both spare columns fail on the dead
  // row, and a spare row on that row hides it for the column.
  hb_mem_model decoder(cfg, 2, 2);
  decoder.randomize(3);
  decoder.inject(dead_wordline(5));
  for (int row : {10, 20, 30}) decoder.inject(stuck_cell(row, hb_bitline(cfg, 3, 0), 1));
  hb_spare_records seen = alloc.spare_test(decoder, none);
  check(seen[0] == record_of({}) && seen[1] == record_of({}) && seen[2] == record_of({5}) &&
            seen[3] == record_of({5}),
        "dead wordline: both spare columns record row 5, spare rows clean");
  hb_alloc_result ar3 = alloc.solve(decoder, none);
  check(ar3.repairable && ar3.passes == 2 && ar3.records == seen && alloc.check(decoder, ar3.entries).pass &&
            (holds(ar3.entries, 0, 5) || holds(ar3.entries, 1, 5)) &&
            (holds(ar3.entries, 2, 3) || holds(ar3.entries, 3, 3)),
        "dead wordline: a spare row on row 5 and a spare column on bit 3 repair it");
  hb_spare_set lone(4);
  lone[2] = {true, 3, false};
  lone[0] = {true, 5, false};
  hb_spare_set bare(4);
  bare[2] = {true, 3, false};
  check(hb_cover_allowed(lone, {true, false, true, false}, 2, seen) &&
            hb_cover_allowed(lone, {false, false, true, false}, 2, seen) &&
            !hb_cover_allowed(bare, {false, false, true, false}, 2, seen),
        "dead wordline: column 0 on bit 3 only with a spare row on row 5, new or from an earlier pass");

  // AR-3: a bitline fault through the spare rows, with a dead wordline that needs a row.
  // Both spare rows record bit 3, so they can only go where a column takes bit 3.
  hb_mem_model bitline(cfg, 2, 2);
  for (int row = 0; row < cfg.rows + 2; ++row) bitline.inject(stuck_cell(row, hb_bitline(cfg, 3, 0), 1));
  bitline.inject(dead_wordline(40));
  hb_spare_records through = alloc.spare_test(bitline, none);
  check(through[0] == record_of({3}) && through[1] == record_of({3}) && through[2] == record_of({40}) &&
            through[3] == record_of({40}),
        "bitline fault: both spare rows record bit 3, both columns the dead row");
  hb_alloc_result reach = alloc.solve(bitline, none);
  int rows_on_40 = holds(reach.entries, 0, 40) + holds(reach.entries, 1, 40);
  check(reach.repairable && reach.passes == 2 && rows_on_40 == 1 &&
            (holds(reach.entries, 2, 3) || holds(reach.entries, 3, 3)) && alloc.check(bitline, reach.entries).pass,
        "bitline fault: one spare row on row 40 and one spare column on bit 3 in one pass");
  bitline.inject(dead_wordline(41));
  bitline.inject(dead_wordline(42));
  check(!alloc.solve(bitline, none).repairable, "bitline fault with three dead rows has no cover");

  // AR-3: a spare row cell that fails only under spare column 0. Neither image reaches it,
  // so the first cover meets it in the retest and spare column 1 takes the bit.
  hb_mem_model under(cfg, 2, 2);
  under.inject(dead_wordline(20));
  for (int row = 0; row < cfg.rows; ++row) under.inject(stuck_cell(row, hb_bitline(cfg, 6, 0), 0));
  under.inject(stuck_cell(cfg.rows, main_cols, 1));
  hb_spare_records hidden = alloc.spare_test(under, none);
  check(hidden[0] == record_of({}) && hidden[1] == record_of({}) && hidden[2] == record_of({20}) &&
            hidden[3] == record_of({20}),
        "spare row under spare column 0: the test sees only the dead row");
  hb_alloc_result retest = alloc.solve(under, none);
  check(retest.repairable && alloc.check(under, retest.entries).pass && retest.added >= 2,
        "spare row under spare column 0: repairable");
  hb_spare_set pair(4);
  pair[0] = {true, 20, false};
  pair[2] = {true, 6, false};
  std::vector<hb_fail_cell> left = alloc.fail_cells(under, pair);
  check(hb_cover_allowed(pair, {true, false, true, false}, 2, hidden) &&
            left == std::vector<hb_fail_cell>({{20, 6}}),
        "spare row 0 on row 20 with spare column 0 on bit 6 leaves the cell under both");
  pair[3] = {true, 6, false};
  check(alloc.check(under, pair).pass && hb_cover_allowed(pair, {false, false, false, true}, 2, hidden),
        "spare column 1 on bit 6 clears it in the retest, its row 20 held by spare row 0 of pass 1");

  // Old entries: the spare test runs on the free spares only
  hb_mem_model aged(cfg, 2, 2);
  aged.inject(stuck_cell(cfg.rows + 1, hb_bitline(cfg, 2, 0), 1));
  aged.inject(stuck_cell(cfg.rows + 1, hb_bitline(cfg, 5, 0), 0));
  for (int bit : {0, 1, 6}) aged.inject(stuck_cell(33, hb_bitline(cfg, bit, 0), 1));
  hb_spare_set old(4);
  old[0] = {true, 7, true};
  old[3] = {true, 5, true};
  hb_alloc_result aged_result = alloc.solve(aged, old);
  check(aged_result.records[1] == record_of({2}) && !aged_result.records[0].tested &&
            !aged_result.records[3].tested && aged_result.records[2] == record_of({}),
        "old entries: spare row 1 records bit 2, bit 5 lies under the old column");
  check(aged_result.repairable && holds(aged_result.entries, 1, 33) && holds(aged_result.entries, 2, 2) &&
            alloc.check(aged, aged_result.entries).pass,
        "old entries: spare row 1 on row 33 takes spare column 0 on bit 2 with it");
  hb_spare_set alone = old;
  alone[1] = {true, 33, false};
  check(!hb_cover_allowed(alone, {false, true, false, false}, 2, aged_result.records) &&
            !alloc.check(aged, alone).pass,
        "old entries: spare row 1 alone on row 33 is refused, and it would fail");

  // Restricted spare test against whole-memory runs, from the memory's own contents
  int agree = 0;
  int compared = 0;
  int recorded_maps = 0;
  for (const build_entry& entry : builds()) {
    if (std::string(entry.name) == "large8") continue;
    hb_ref_model build_model(entry.build, entry.mems);
    int spares = entry.build.spare_rows + entry.build.spare_cols;
    for (int mem = 0; mem < static_cast<int>(entry.mems.size()); ++mem) {
      if (entry.mems[mem].depth > 1024) continue;
      hb_repair_alloc build_alloc(build_model, mem);
      for (int k = 0; k < 6; ++k) {
        std::string name = std::string(entry.name) + ".sparetest." + std::to_string(k) + ".m" + std::to_string(mem);
        hb_fault_map map = hb_repair_map(entry.mems[mem], entry.build.spare_rows, entry.build.spare_cols, name);
        hb_mem_model target(entry.mems[mem], entry.build.spare_rows, entry.build.spare_cols);
        target.randomize(k + 29 * mem);
        for (const hb_fault& fault : map.faults) target.inject(fault);
        hb_spare_set start(spares);
        if (k % 3 == 2) start[0] = {true, 1, true};
        hb_spare_records quick = build_alloc.spare_test(target, start, true);
        hb_spare_records whole = full_spare_test(build_model, mem, target, start);
        compared++;
        agree += quick == whole;
        bool any = false;
        for (const hb_spare_record& item : quick) any = any || !item.clean();
        recorded_maps += any;
        if (quick != whole)
          std::printf("FAIL spare test on %s: restricted %s, whole memory %s\n", name.c_str(),
                      hb_record_text(quick, entry.build.spare_rows).c_str(),
                      hb_record_text(whole, entry.build.spare_rows).c_str());
      }
    }
  }
  std::printf("INFO  spare test against whole-memory runs on %d maps, %d with recorded fails\n", compared,
              recorded_maps);
  check(compared > 100 && agree == compared && recorded_maps > 10,
        "restricted spare test gives the whole memory's records (" + std::to_string(agree) + " of " +
            std::to_string(compared) + ")");
}

// Fault maps

static void test_fault_maps() {
  hb_fault_map one = hb_repair_map(hb_cfg_large::mems[5], 2, 2, "maple.3.m5");
  hb_fault_map two = hb_repair_map(hb_cfg_large::mems[5], 2, 2, "maple.3.m5");
  hb_fault_map other = hb_repair_map(hb_cfg_large::mems[5], 2, 2, "maple.4.m5");
  bool same = one.recipe == two.recipe && one.faults.size() == two.faults.size();
  for (size_t k = 0; k < one.faults.size() && same; ++k) same = one.faults[k].label == two.faults[k].label;
  bool differs = one.recipe != other.recipe || one.faults.size() != other.faults.size();
  for (size_t k = 0; k < one.faults.size() && !differs; ++k)
    differs = one.faults[k].label != other.faults[k].label;
  check(same && differs, "fault maps follow their seed names");

  for (const build_entry& entry : builds()) {
    if (std::string(entry.name) == "large8") continue;
    hb_ref_model model(entry.build, entry.mems);
    int spares = entry.build.spare_rows + entry.build.spare_cols;
    std::set<std::string> parts;
    bool inside = true;
    int maps = 0;
    int unrepairable = 0;
    int several = 0;
    int repairable = 0;
    for (int mem = 0; mem < static_cast<int>(entry.mems.size()); ++mem) {
      hb_repair_alloc alloc(model, mem);
      for (int k = 0; k < 8; ++k) {
        std::string name = std::string(entry.name) + ".mix." + std::to_string(k) + ".m" + std::to_string(mem);
        hb_fault_map map = hb_repair_map(entry.mems[mem], entry.build.spare_rows, entry.build.spare_cols, name);
        size_t start = 0;
        while (start <= map.recipe.size()) {
          size_t end = map.recipe.find('+', start);
          if (end == std::string::npos) end = map.recipe.size();
          parts.insert(map.recipe.substr(start, end - start));
          start = end + 1;
        }
        hb_mem_model memory(entry.mems[mem], entry.build.spare_rows, entry.build.spare_cols);
        try {
          for (const hb_fault& fault : map.faults) memory.inject(fault);
        } catch (const std::exception&) {
          inside = false;
          continue;
        }
        hb_alloc_result result = alloc.solve(memory, hb_spare_set(spares));
        maps++;
        if (!result.failing) continue;
        if (result.repairable) {
          repairable++;
          several += result.added >= 2;
        } else {
          unrepairable++;
        }
      }
    }
    double share = maps ? 100.0 * unrepairable / maps : 0;
    std::printf("INFO  %s: %d maps, %d repairable, %d unrepairable (%.0f%%), %d need two spares or more\n",
                entry.name, maps, repairable, unrepairable, share, several);
    check(inside, std::string("every map fault lies inside the array, ") + entry.name);
    check(share > 25 && share < 42, std::string("about a third of the maps are unrepairable, ") + entry.name);
    std::set<std::string> wanted = {"cell", "row", "word", "samerow", "sparerow"};
    if (entry.build.spare_cols) wanted = {"cell", "cells", "row", "column", "cluster", "word", "samerow", "sparerow", "sparecol"};
    bool all = true;
    for (const std::string& part : wanted) all = all && parts.count(part);
    check(all, std::string("maps use every kind of part, ") + entry.name);
    if (entry.build.spare_cols)
      check(several * 2 > repairable, "most repairable maps of the large build need several spares");
  }
}

// Campaign determinism

static void test_campaign() {
  const hb_mem_cfg& cfg = hb_cfg_large::mems[13];
  std::vector<hb_fault> one = hb_fault_campaign(cfg, 2, 2, "seed-a", true);
  std::vector<hb_fault> two = hb_fault_campaign(cfg, 2, 2, "seed-a", true);
  std::vector<hb_fault> other = hb_fault_campaign(cfg, 2, 2, "seed-b", true);
  bool same = one.size() == two.size();
  for (size_t k = 0; k < one.size() && same; ++k) same = one[k].label == two[k].label;
  bool differs = one.size() != other.size();
  for (size_t k = 0; k < one.size() && !differs; ++k) differs = one[k].label != other[k].label;
  check(same, "campaign is deterministic for one seed name");
  check(differs, "campaign changes with the seed name");

  std::set<hb_fault_kind> kinds;
  bool last_row = false;
  bool last_bit = false;
  for (const hb_fault& fault : one) {
    kinds.insert(fault.kind);
    last_row = last_row || (fault.victim.row == cfg.rows - 1);
    last_bit = last_bit || (fault.kind == hb_fault_kind::stuck_at &&
                            fault.victim.col == hb_bitline(cfg, cfg.width - 1, 0));
  }
  check(kinds.size() == 10, "campaign covers every fault class");
  check(last_row && last_bit && cfg.rows == 75, "campaign hits the last row of a 75-row memory and the last bit");

  hb_mem_model memory(cfg, 2, 2);
  bool injectable = true;
  for (const hb_fault& fault : one) {
    try {
      memory.inject(fault);
    } catch (const std::exception&) {
      injectable = false;
    }
  }
  check(injectable, "every campaign fault is inside the array");
}

// In-field test

static hb_word random_word(uint64_t& state, int width) {
  auto next = [&state] {
    state = state * 6364136223846793005ull + 1442695040888963407ull;
    return state ^ (state >> 29);
  };
  hb_word word;
  word.lo = next();
  word.hi = next();
  return word & hb_word::ones(width);
}

static std::vector<hb_word> contents(hb_mem_model& memory) {
  std::vector<hb_word> words;
  for (int addr = 0; addr < memory.cfg().depth; ++addr) words.push_back(memory.read(addr));
  return words;
}

static void test_safe_signature() {
  uint64_t state = 0x5AFE;
  bool undone = true;
  bool redone = true;
  for (int k = 0; k < 2000; ++k) {
    hb_word start = random_word(state, 72);
    hb_sig sig;
    sig.lo = start.lo;
    sig.hi = start.hi;
    hb_word word = random_word(state, 1 + k % 72);
    undone &= hb_sig_inverse(hb_sig_forward(sig, word), word) == sig;
    redone &= hb_sig_forward(hb_sig_inverse(sig, word), word) == sig;
  }
  check(undone, "safe: the inverse update undoes the forward one");
  check(redone, "safe: the forward update undoes the inverse one");

  // Hand-worked steps: a word enters a zero register as it is, and bit 71 feeds back G
  hb_word word;
  word.lo = 0x0123456789ABCDEFull;
  word.hi = 0xA5;
  hb_sig entered = hb_sig_forward(hb_sig(), word);
  check(entered.lo == word.lo && entered.hi == 0xA5, "safe: a word enters a zero signature as it is");
  hb_sig top;
  top.hi = 0x80;
  hb_sig shifted = hb_sig_forward(top, hb_word());
  check(shifted.lo == ((1ull << 0) | (1ull << 19) | (1ull << 25)) && shifted.hi == 0x04,
        "safe: bit 71 shifts out and feeds back bits 0, 19, 25 and 66");
  hb_sig low;
  low.lo = 1ull << 63;
  hb_sig carried = hb_sig_forward(low, hb_word());
  check(carried.lo == 0 && carried.hi == 1, "safe: bit 63 shifts into bit 64");

  // A down pass of the inverse update over the same words ends at zero
  std::vector<hb_word> words;
  hb_sig prediction;
  for (int k = 0; k < 300; ++k) {
    words.push_back(random_word(state, 40));
    prediction = hb_sig_forward(prediction, words.back());
  }
  hb_sig back = prediction;
  for (int k = 299; k >= 0; --k) back = hb_sig_inverse(back, words[k]);
  check(back.zero() && !prediction.zero(), "safe: the inverse pass from P over the reversed words ends at zero");
}

static void test_safe_turn() {
  check(hb_safe_next_memory(0x0, 0, true, 8) == -1, "safe: an empty mask gives no memory");
  check(hb_safe_next_memory(0x9, 0, true, 8) == 0, "safe: the first test takes the lowest index");
  check(hb_safe_next_memory(0x9, 0, false, 8) == 3, "safe: the next test takes the next index above LAST");
  check(hb_safe_next_memory(0x9, 3, false, 8) == 0, "safe: the turn wraps to the lowest index");
  check(hb_safe_next_memory(0x8, 3, false, 8) == 3, "safe: a single memory is taken every time");
  check(hb_safe_next_memory(0x24, 2, false, 8) == 5, "safe: LAST inside the mask moves on");
  check(hb_safe_next_memory(0x24, 3, false, 8) == 5, "safe: LAST outside the mask moves on");
  check(hb_safe_next_memory(0x100, 0, true, 8) == -1, "safe: mask bits above the memories are ignored");
  check(hb_safe_next_memory(0x80000001u, 0, false, 32) == 31, "safe: memory 31 of the large build");
}

static void test_safe_fault_free() {
  for (const build_entry& entry : builds()) {
    bool matched = true;
    bool kept = true;
    bool counted = true;
    bool signatures = true;
    for (size_t m = 0; m < entry.mems.size(); ++m) {
      const hb_mem_cfg& cfg = entry.mems[m];
      hb_mem_model memory(cfg, entry.build.spare_rows, entry.build.spare_cols);
      memory.randomize(1000 + m);
      std::vector<hb_word> before = contents(memory);
      hb_safe_model model(cfg);
      hb_safe_result result = model.run(memory, true, static_cast<int>(m * 5));
      for (int element = 1; element < HB_SAFE_ELEMENTS; ++element)
        matched &= result.compared[element] && result.matched[element];
      matched &= result.intact && !result.alarm && result.selfcheck_pass;
      signatures &= result.end[1] == result.prediction && result.end[2] == result.prediction &&
                    result.end[3].zero() && result.end[4].zero() &&
                    result.end[5] == result.prediction;
      kept &= contents(memory) == before;
      uint64_t n = static_cast<uint64_t>(cfg.depth);
      counted &= result.reads == 2 + 6 * n && result.writes == 4 * n &&
                 model.window_slots(true) == 2 + 2 * n + 4 * n * (cfg.rlat + 1) &&
                 model.stream(true).size() == result.ops.size();
    }
    check(matched, std::string("safe: a fault-free memory matches in every element, ") + entry.name);
    check(signatures, std::string("safe: elements 1, 2 and 5 end at P and 3 and 4 at zero, ") + entry.name);
    check(kept, std::string("safe: a fault-free memory keeps its contents, ") + entry.name);
    check(counted, std::string("safe: reads, writes and issue slots of the window, ") + entry.name);
  }

  // Every address once per element in row-fast order, elements 3 and 4 reversed
  const hb_mem_cfg& cfg = hb_cfg_large::mems[7];
  hb_safe_model model(cfg);
  std::set<uint32_t> seen(model.order().begin(), model.order().end());
  check(seen.size() == static_cast<size_t>(cfg.depth), "safe: the order visits every address once");
  hb_mem_model probe(cfg, 2, 2);
  int row = 0;
  int position = 0;
  probe.physical(model.order()[1], row, position);
  check(row == 0 && position == 1, "safe: the order is row-fast");
  check(model.address(3, 0) == model.order().back() && model.address(4, cfg.depth - 1) == model.order()[0],
        "safe: elements 3 and 4 run down");
  check(model.selfcheck_address() == probe.pin_address(0, 0), "safe: the self-check word is row 0, position 0");
  check(model.selfcheck_bit(30) == 0 && model.selfcheck_bit(23) == 23, "safe: a self-check bit past the width is bit 0");

  // Window target on the 8,192-word memories
  for (const build_entry& entry : builds())
    for (const hb_mem_cfg& each : entry.mems)
      if (each.depth == 8192)
        check(hb_safe_model(each).window_slots(true) <= 16ull * 8192 + 256,
              std::string("safe: the issue slots fit the window target, ") + entry.name);
}

static void test_safe_faults() {
  const hb_mem_cfg& cfg = hb_cfg_large::mems[14];
  hb_safe_model model(cfg);
  int n = cfg.depth;

  // A stuck-at opposite to what the cell holds when it appears, which after element 0 is
  // the owner's bit and after element 3 its complement
  auto stuck_case = [&](int address, int bit, int appear_element, uint64_t seed) {
    hb_mem_model memory(cfg, 2, 2);
    memory.randomize(seed);
    hb_cell cell = memory.cell_of(address, bit);
    hb_safe_hooks hooks;
    bool injected = false;
    hooks.before = [&](const hb_safe_op& op, hb_mem_model& target) {
      if (!injected && op.element == appear_element) {
        hb_fault fault;
        fault.kind = hb_fault_kind::stuck_at;
        fault.victim = cell;
        fault.value = !target.stored(cell);
        target.inject(fault);
        injected = true;
      }
    };
    return model.run(memory, true, 3, hb_safe_stop(), hooks);
  };
  hb_safe_result exposed = stuck_case(77, 5, 1, 21);
  check(exposed.compared[1] && !exposed.matched[1], "safe: a stuck-at that the owner's data exposes mismatches in element 1");
  check(!exposed.intact && exposed.alarm && exposed.code == HB_SAFE_CODE_SIGNATURE &&
            exposed.failed && !exposed.skipped && exposed.err == (1u << 9),
        "safe: the mismatch gives alarm code 1, ERR.SAFE, SAFE_FAILED and own_intact low");
  hb_safe_result skipped = hb_safe_model::skip();
  check(skipped.intact && skipped.skipped && !skipped.failed && skipped.err == (1u << 3) &&
            skipped.reads == 0,
        "safe: a skipped test leaves own_intact high and sets ERR.GNT and SAFE_SKIPPED");
  hb_safe_result late = stuck_case(n - 1, cfg.width - 1, 4, 22);
  check(late.matched[1] && late.matched[2] && late.matched[3] && !late.matched[4] && !late.intact,
        "safe: a stuck-at appearing in element 4 mismatches from element 4 on");

  // A stuck-at present at grant at the owner's value still fails the complemented pass
  {
    hb_mem_model memory(cfg, 2, 2);
    memory.randomize(23);
    hb_fault fault;
    fault.kind = hb_fault_kind::stuck_at;
    fault.victim = memory.cell_of(500, 9);
    fault.value = memory.stored(fault.victim);
    memory.inject(fault);
    hb_safe_result result = model.run(memory, false, 0);
    check(result.matched[1] && !result.matched[2] && !result.intact,
          "safe: a stuck-at at the owner's value shows in element 2");
  }

  // Transition and coupling faults that appear inside the window
  auto appear_case = [&](const hb_fault& fault, int element, uint64_t seed) {
    hb_mem_model memory(cfg, 2, 2);
    memory.randomize(seed);
    hb_safe_hooks hooks;
    bool injected = false;
    hooks.before = [&](const hb_safe_op& op, hb_mem_model& target) {
      if (!injected && op.element == element) {
        target.inject(fault);
        injected = true;
      }
    };
    return model.run(memory, true, 0, hb_safe_stop(), hooks);
  };
  hb_mem_model layout(cfg, 2, 2);
  hb_fault transition;
  transition.kind = hb_fault_kind::transition;
  transition.victim = layout.cell_of(40, 2);
  transition.value = 1;
  hb_safe_result rising = appear_case(transition, 1, 24);
  check(rising.mismatches > 0 && !rising.intact, "safe: a transition fault appearing in element 1 mismatches");
  hb_fault coupling;
  coupling.kind = hb_fault_kind::coupling_inversion;
  coupling.aggressor = layout.cell_of(41, 2);
  coupling.victim = layout.cell_of(300, 7);
  coupling.trigger = 1;
  hb_safe_result coupled = appear_case(coupling, 1, 25);
  check(coupled.mismatches > 0 && !coupled.intact, "safe: an inversion coupling fault appearing in element 1 mismatches");

  // Comparator self-check: a second read that differs from the first
  {
    hb_mem_model memory(cfg, 2, 2);
    memory.randomize(26);
    std::vector<hb_word> before = contents(memory);
    hb_safe_hooks hooks;
    hooks.read = [](const hb_safe_op& op, hb_word& word) {
      if (op.element == HB_SAFE_SELFCHECK && op.index == 1) word.set_bit(0, !word.bit(0));
    };
    hb_safe_result result = model.run(memory, true, 4, hb_safe_stop(), hooks);
    check(!result.selfcheck_pass && result.selfcheck_code == HB_SAFE_CODE_COMPARATOR &&
              result.code == HB_SAFE_CODE_COMPARATOR && result.alarm && !result.intact &&
              result.mismatches == 0 && contents(memory) == before,
          "safe: a changed second self-check read fails with code 2 and the march still runs");
    hb_mem_model quiet(cfg, 2, 2);
    quiet.randomize(26);
    hb_safe_result off = model.run(quiet, false, 4, hb_safe_stop(), hooks);
    check(off.intact && !off.selfcheck_ran && off.reads == 6ull * n, "safe: with the self-check off no word is read twice");
  }

  // A mismatch before an early release
  {
    hb_mem_model memory(cfg, 2, 2);
    memory.randomize(27);
    hb_fault fault;
    fault.kind = hb_fault_kind::stuck_at;
    fault.victim = memory.cell_of(12, 0);
    fault.value = !memory.stored(fault.victim);
    hb_safe_hooks hooks;
    bool injected = false;
    hooks.before = [&](const hb_safe_op& op, hb_mem_model& target) {
      if (!injected && op.element == 1) {
        target.inject(fault);
        injected = true;
      }
    };
    hb_safe_stop stop;
    stop.element = 3;
    stop.done = 100;
    hb_safe_result result = model.run(memory, true, 0, stop, hooks);
    check(result.released && !result.matched[1] && !result.compared[3] && !result.intact &&
              result.code == HB_SAFE_CODE_SIGNATURE,
          "safe: a mismatch before an early release leaves own_intact low");
  }
}

static void test_safe_restore() {
  uint64_t state = 0xE1E;
  for (const build_entry& entry : builds()) {
    bool sets = true;
    bool restored = true;
    bool quiet = true;
    for (size_t m = 0; m < entry.mems.size(); ++m) {
      const hb_mem_cfg& cfg = entry.mems[m];
      if (cfg.depth > 1024) continue;
      hb_safe_model model(cfg);
      uint32_t n = model.words();
      std::vector<hb_safe_stop> stops;
      for (int element = HB_SAFE_SELFCHECK; element < HB_SAFE_ELEMENTS; ++element) {
        uint32_t last = element == HB_SAFE_SELFCHECK ? 2 : n;
        for (uint32_t done : {0u, 1u, last - 1, last, static_cast<uint32_t>(random_word(state, 32).lo % (last + 1))}) {
          hb_safe_stop stop;
          stop.element = element;
          stop.done = done;
          stops.push_back(stop);
        }
      }
      for (const hb_safe_stop& stop : stops) {
        hb_mem_model memory(cfg, entry.build.spare_rows, entry.build.spare_cols);
        memory.randomize(state++);
        std::vector<hb_word> before = contents(memory);

        // The complemented words at the stop, found by replaying the stream alone
        hb_mem_model replay = memory;
        for (const hb_safe_op& op : model.stream(true, stop)) {
          hb_word word = replay.read(op.addr);
          if (op.write) replay.write(op.addr, ~word & hb_word::ones(cfg.width));
        }
        std::vector<uint32_t> changed;
        for (uint32_t addr : model.order())
          if (replay.read(addr) != before[addr]) changed.push_back(addr);

        hb_safe_result result = model.run(memory, true, 0, stop);
        sets &= result.restored == changed && result.restored == model.restore_set(stop);
        restored &= contents(memory) == before;
        quiet &= result.intact && !result.alarm && result.released;
        for (int element = 0; element < HB_SAFE_ELEMENTS; ++element)
          quiet &= result.compared[element] ==
                   (element > 0 && (element < stop.element || (element == stop.element && stop.done == n)));
      }
    }
    check(sets, std::string("safe: the restore takes exactly the complemented addresses, ") + entry.name);
    check(restored, std::string("safe: the restore gives back the original contents, ") + entry.name);
    check(quiet, std::string("safe: a released test compares only finished elements and stays intact, ") + entry.name);
  }

  const hb_mem_cfg& cfg = hb_cfg_small::mems[0];
  hb_safe_model model(cfg);
  hb_safe_stop boundary;
  boundary.element = 1;
  boundary.done = model.words();
  hb_safe_stop early_two;
  early_two.element = 2;
  early_two.done = 1;
  check(model.restore_set(boundary).size() == 8192 && model.restore_set(early_two).size() == 8191,
        "safe: the worst release points restore every or all but one address of 8,192");
}

// Two-port memory cycle and port faults

namespace {

bool throws(hb_mem_model& memory, const hb_fault& fault) {
  try {
    memory.inject(fault);
  } catch (const std::invalid_argument&) {
    return true;
  }
  return false;
}

hb_word word_of(uint64_t lo) {
  hb_word word;
  word.lo = lo;
  return word;
}

}  // namespace

static void test_twoport_cycle() {
  // Large memory 13: 300x20, column mux 4, layout 1, no twist, 75 rows
  const hb_mem_cfg& cfg = hb_cfg_large::mems[13];
  const hb_word ones = hb_word::ones(cfg.width);
  hb_mem_model memory(cfg, 2, 2);
  auto at = [&](int row, int position) { return memory.pin_address(row, position); };
  hb_word rdata;

  memory.fill(0);
  memory.write(at(5, 1), word_of(0x12345));
  memory.cycle(true, at(5, 1), rdata, true, at(5, 1), word_of(0xABCDE));
  check(rdata == word_of(0x12345) && memory.read(at(5, 1)) == word_of(0xABCDE) &&
            memory.same_word_cycles() == 1,
        "both ports on one word: old data read, new data written, cycle counted");
  memory.cycle(true, at(5, 1), rdata, true, at(6, 1), word_of(0x0F0F0));
  check(rdata == word_of(0xABCDE) && memory.read(at(6, 1)) == word_of(0x0F0F0) &&
            memory.same_word_cycles() == 1,
        "read and write of two words in one cycle");
  memory.cycle(true, at(6, 1), rdata, false, 0, hb_word());
  bool read_only = rdata == word_of(0x0F0F0);
  memory.cycle(false, 0, rdata, true, at(7, 2), word_of(0x55555), word_of(0x000FF));
  check(read_only && rdata == hb_word() && memory.read(at(7, 2)) == word_of(0x00055),
        "one-port cycles are plain reads and masked writes");
  int errors = memory.address_errors();
  memory.cycle(true, 300, rdata, true, 301, ones);
  check(memory.address_errors() == errors + 2 && rdata == hb_word(),
        "addresses at or above depth count on both ports");

  // Wordline short: write wordline 10, read wordline 11
  hb_fault short_rows;
  short_rows.kind = hb_fault_kind::wordline_short;
  short_rows.aggressor = {10, -1};
  short_rows.victim = {11, -1};
  auto rows_case = [&](bool spare_row, bool spare_col) {
    memory.clear_faults();
    memory.set_repair_bits(0);
    if (spare_row) memory.set_spare_row(0, true, at(10, 2) >> cfg.caw);
    if (spare_col) memory.set_spare_col(1, true, 2);
    memory.fill(0);
    memory.inject(short_rows);
    memory.write(at(9, 0), word_of(0xF0F0F));
    memory.write(at(11, 0), word_of(0x3C3C3));
    memory.write(at(11, 3), word_of(0xFFFFF));
    memory.write(at(10, 2), word_of(0x11111));
  };
  rows_case(false, false);
  memory.cycle(true, at(9, 0), rdata, true, at(10, 2), word_of(0x22222));
  check(rdata == word_of(0xF0F0F & 0x3C3C3) && memory.read(at(10, 2)) == word_of(0x22222),
        "wordline short: read of another row returns the AND with row r' per column");
  memory.cycle(true, at(11, 0), rdata, true, at(10, 2), word_of(0x33333));
  bool own = rdata == word_of(0x3C3C3);
  memory.cycle(true, at(9, 0), rdata, true, at(12, 2), word_of(0x33333));
  bool other_row = rdata == word_of(0xF0F0F);
  memory.write(at(10, 1), ones);
  bool single = memory.read(at(9, 0)) == word_of(0xF0F0F);
  check(own && other_row && single,
        "wordline short not sensitized: read of r', write of another row, one port at a time");
  rows_case(true, false);
  memory.cycle(true, at(9, 0), rdata, true, at(10, 2), word_of(0x22222));
  check(rdata == word_of(0xF0F0F), "wordline short cured by a spare row on the written row");
  rows_case(false, true);
  memory.cycle(true, at(9, 0), rdata, true, at(10, 2), word_of(0x22222));
  check(rdata == word_of((0xF0F0F & 0x3C3C3) | 0x4),
        "wordline short cured in the bit of a spare column only");

  // Bitline short: bit 3 (odd, layout 1) has position 1 on column 14 and position 0 on 15
  check(memory.bitline(3, 1) == 14 && memory.bitline(3, 0) == 15, "layout 1 columns of bit 3");
  hb_fault short_cols;
  short_cols.kind = hb_fault_kind::bitline_short;
  short_cols.aggressor = {-1, 14};
  short_cols.victim = {-1, 15};
  auto cols_case = [&](bool spare_row, bool spare_col) {
    memory.clear_faults();
    memory.set_repair_bits(0);
    if (spare_row) memory.set_spare_row(1, true, at(20, 1) >> cfg.caw);
    if (spare_col) memory.set_spare_col(0, true, 3);
    memory.fill(0);
    memory.inject(short_cols);
    memory.write(at(30, 0), word_of(0x00000));
  };
  cols_case(false, false);
  memory.cycle(true, at(30, 0), rdata, true, at(20, 1), word_of(0x00008));
  check(rdata == word_of(0x00008) && memory.read(at(30, 0)) == hb_word(),
        "bitline short: the read of column c' returns the value driven on c");
  memory.cycle(true, at(30, 0), rdata, true, at(20, 1), word_of(0x00008), word_of(0xFFFF7));
  bool masked = rdata == hb_word();
  memory.cycle(true, at(30, 2), rdata, true, at(20, 1), word_of(0x00008));
  bool elsewhere = rdata == hb_word();
  memory.cycle(true, at(30, 0), rdata, true, at(20, 0), word_of(0x00008));
  bool same_column = rdata == hb_word();
  check(masked && elsewhere && same_column,
        "bitline short not sensitized: mask bit off, other position read, c' driven itself");
  cols_case(false, true);
  memory.cycle(true, at(30, 0), rdata, true, at(20, 1), word_of(0x00008));
  check(rdata == hb_word(), "bitline short cured by a spare column on the failing bit");
  cols_case(true, false);
  memory.cycle(true, at(30, 0), rdata, true, at(20, 1), word_of(0x00008));
  check(rdata == word_of(0x00008), "a spare row on the written row leaves a bitline short");

  // Concurrent-read disturb: victim (40, 15) bit 3 position 0, aggressor (41, 15) below it
  hb_fault disturb;
  disturb.kind = hb_fault_kind::read_disturb;
  disturb.victim = {40, 15};
  disturb.aggressor = {41, 15};
  auto disturb_case = [&](bool spare_row, bool spare_col) {
    memory.clear_faults();
    memory.set_repair_bits(0);
    if (spare_row) memory.set_spare_row(0, true, at(41, 0) >> cfg.caw);
    if (spare_col) memory.set_spare_col(1, true, 3);
    memory.fill(0);
    memory.inject(disturb);
    memory.write(at(40, 0), word_of(0x00008));
    memory.write(at(41, 0), word_of(0x00008));
  };
  disturb_case(false, false);
  memory.cycle(true, at(40, 0), rdata, true, at(41, 0), hb_word());
  check(rdata == hb_word() && memory.read(at(40, 0)) == hb_word(),
        "read disturb: the victim flips, reads flipped and keeps it");
  disturb_case(false, false);
  memory.cycle(true, at(40, 0), rdata, true, at(41, 0), word_of(0x00008));
  bool same_value = rdata == word_of(0x00008);
  memory.write(at(41, 0), hb_word());
  bool alone = memory.read(at(40, 0)) == word_of(0x00008);
  memory.cycle(true, at(40, 1), rdata, true, at(41, 0), word_of(0x00008));
  memory.cycle(true, at(40, 1), rdata, true, at(41, 0), hb_word());
  bool other_word = memory.read(at(40, 0)) == word_of(0x00008);
  memory.cycle(true, at(40, 0), rdata, true, at(41, 0), hb_word(), word_of(0xFFFF7));
  bool masked_off = rdata == word_of(0x00008);
  check(same_value && alone && other_word && masked_off,
        "read disturb not sensitized: same value, one port, other word read, mask bit off");
  disturb_case(true, false);
  memory.cycle(true, at(40, 0), rdata, true, at(41, 0), hb_word());
  check(rdata == word_of(0x00008), "read disturb cured by a spare row on the aggressor's row");
  disturb_case(false, true);
  memory.cycle(true, at(40, 0), rdata, true, at(41, 0), hb_word());
  check(rdata == word_of(0x00008), "read disturb cured by a spare column on the victim's bit");
  memory.clear_faults();
  memory.set_repair_bits(0);
  memory.set_spare_row(1, true, at(40, 0) >> cfg.caw);
  memory.fill(0);
  memory.inject(disturb);
  memory.write(at(40, 0), word_of(0x00008));
  memory.write(at(41, 0), word_of(0x00008));
  memory.cycle(true, at(40, 0), rdata, true, at(41, 0), hb_word());
  check(rdata == word_of(0x00008) && memory.stored(disturb.victim) == 0,
        "read disturb cured by a spare row on the victim's row");
  memory.set_repair_bits(0);

  // Decoder faults on one port
  hb_fault decoder;
  decoder.kind = hb_fault_kind::decoder_many_to_one;
  decoder.victim = {50, 2};
  decoder.aggressor = {51, 2};
  decoder.port = hb_port::read;
  memory.clear_faults();
  memory.fill(0);
  memory.inject(decoder);
  memory.write(at(50, 2), word_of(0x00AAA));
  memory.write(at(51, 2), word_of(0x00555));
  check(memory.read(at(50, 2)) == word_of(0x00555) && memory.read(at(51, 2)) == word_of(0x00555),
        "read-decoder fault: the write reaches its word, the read the other slot");
  decoder.kind = hb_fault_kind::decoder_no_access;
  decoder.port = hb_port::write;
  memory.clear_faults();
  memory.fill(0);
  memory.inject(decoder);
  memory.write(at(50, 2), word_of(0x00AAA));
  bool lost = memory.read(at(50, 2)) == hb_word();
  memory.poke({50, memory.bitline(0, 2)}, 1);
  check(lost && memory.read(at(50, 2)) == word_of(1),
        "write-decoder fault: the write is lost, the read works");
  decoder.port = hb_port::both;
  memory.clear_faults();
  memory.inject(decoder);
  check(memory.read(at(50, 2)) == hb_word(), "decoder fault on both ports as before");

  // Injection rules
  memory.clear_faults();
  hb_fault bad = short_rows;
  bad.victim = {12, -1};
  bool far_rows = throws(memory, bad);
  bad = short_cols;
  bad.victim = {-1, 16};
  bool far_cols = throws(memory, bad);
  bad = disturb;
  bad.aggressor = {42, 15};
  bool far_cells = throws(memory, bad);
  bad.aggressor = {40, 16};
  bool one_word = throws(memory, bad);
  hb_mem_model single_port(hb_cfg_large::mems[12], 2, 2);
  bool single_ok = throws(single_port, short_rows);
  hb_mem_model narrow(hb_cfg_large::mems[27], 2, 2);
  bad.victim = {5, 7};
  bad.aggressor = {5, 8};
  bool mux1_word = throws(narrow, bad);
  bad.aggressor = {6, 7};
  check(far_rows && far_cols && far_cells && one_word && single_ok && mux1_word &&
            !throws(narrow, bad) && !throws(memory, short_rows),
        "port faults outside their rule and on single-port memories are refused");
}

// Pairs in the reference model

namespace {

uint64_t pair_element(std::initializer_list<int> ops, int prow, int pcol, int ppol, int spol,
                      int bg = 0, int dir = 0, int order = 0, bool end = false) {
  hb_element value = hb_element::decode(element(ops, dir));
  value.prow = prow;
  value.pcol = pcol;
  value.ppol = ppol;
  value.spol = spol;
  value.bg = bg;
  value.order = order;
  value.end = end;
  return value.encode();
}

// The partner rule, written out again for the checks
bool expected_partner(const hb_mem_cfg& cfg, int prow, int pcol, int row, int position,
                      int& partner_row, int& partner_position) {
  partner_row = row + prow;
  partner_position = (position + pcol) % cfg.cmux;
  bool same_word = prow == 0 && (pcol == 0 || cfg.cmux == 1);
  return cfg.ports == 2 && partner_row < cfg.rows && !same_word;
}

bool partners_follow(const hb_mem_cfg& cfg, const std::vector<hb_op>& ops, int prow, int pcol) {
  bool ok = !ops.empty();
  for (const hb_op& op : ops) {
    int row;
    int position;
    bool exists = expected_partner(cfg, prow, pcol, op.row, op.position, row, position);
    ok = ok && op.kind == hb_op_kind::pair && op.partner == exists;
    if (exists)
      ok = ok && op.partner_row == row && op.partner_position == position &&
           op.partner_addr == hb_scramble(cfg, (static_cast<uint32_t>(row) << cfg.caw) |
                                                   static_cast<uint32_t>(position));
  }
  return ok;
}

const hb_op* op_at(const std::vector<hb_op>& ops, int row, int position) {
  for (const hb_op& op : ops)
    if (op.row == row && op.position == position) return &op;
  return nullptr;
}

}  // namespace

static void test_pair_fields() {
  bool fields = hb_element::decode(1ull << 57).prow == 1 && hb_element::decode(1ull << 58).prow == 2 &&
                hb_element::decode(1ull << 59).pcol == 1 && hb_element::decode(1ull << 60).ppol == 1 &&
                hb_element::decode(1ull << 61).spol == 1 &&
                hb_element::decode(1ull << 62).reserved == 1 &&
                hb_element::decode(1ull << 62).spol == 0 && hb_element::decode(1ull << 57).hammer == 0;
  hb_element packed;
  packed.prow = 3;
  packed.pcol = 1;
  packed.ppol = 1;
  packed.spol = 1;
  uint64_t value = packed.encode();
  check(fields && ((value >> 57) & 0x3F) == 0x1F && hb_ref_model::parity_ok(value),
        "PROW, PCOL, PPOL, SPOL and bit 62 at bits 57 to 62");

  uint64_t plain = element({2, 1});
  check(hb_ref_model::check(with(plain, [](hb_element& e) { e.prow = 3; }), 0) ==
            hb_element_error::pair_row,
        "PROW 3 is illegal without a pair");
  check(hb_ref_model::check(with(plain, [](hb_element& e) { e.reserved = 1; }), 0) ==
            hb_element_error::reserved_bits,
        "bit 62 set is illegal");
  bool legal = true;
  for (int bg = 0; bg <= 4; ++bg)
    for (int prow = 0; prow <= 2; ++prow)
      legal = legal && hb_ref_model::check(pair_element({6, 7, 2}, prow, 1, 1, 0, bg), 0) ==
                           hb_element_error::none;
  check(legal, "pairs on backgrounds 0 to 4 with every legal PROW are legal");
  check(hb_ref_model::check(pair_element({0, 7}, 0, 0, 0, 0, 6), 0) ==
                hb_element_error::pair_background &&
            hb_ref_model::check(pair_element({6}, 1, 0, 0, 0, 5), 0) ==
                hb_element_error::pair_background,
        "a pair on background 5 or 6 is illegal");
  check(hb_ref_model::check(pair_element({0, 2}, 2, 1, 1, 1, 5), 0) == hb_element_error::none,
        "pair fields without a pair are legal on background 5");
}

static void test_partner_rule() {
  hb_ref_model model(hb_cfg_large::build, table(hb_cfg_large::mems));
  auto stream = [&](int mem, uint64_t first) {
    model.reset();
    model.prog_write(0, with(first, [](hb_element& e) { e.end = 1; }));
    return model.op_stream(mem, HB_ALG_USER);
  };

  // Every form of the rule on memories of both kinds
  bool all = true;
  for (int mem : {3, 13, 17, 27, 12, 6}) {
    const hb_mem_cfg& cfg = hb_cfg_large::mems[mem];
    for (int prow = 0; prow <= 2; ++prow)
      for (int pcol = 0; pcol <= 1; ++pcol)
        for (int dir = 0; dir <= 1; ++dir)
          for (int order = 0; order <= 1; ++order) {
            std::vector<hb_op> ops = stream(mem, pair_element({6, 7}, prow, pcol, 0, 0, 0, dir, order));
            bool ok = ops.size() == 2u * cfg.depth && partners_follow(cfg, ops, prow, pcol);
            if (!ok)
              std::printf("  partner rule wrong on large mem %d PROW %d PCOL %d dir %d order %d\n",
                          mem, prow, pcol, dir, order);
            all = all && ok;
          }
  }
  check(all, "partner rule in both directions and orders on memories of both kinds");

  // Hand-checked edges: 100 rows at column mux 1 (mem 17), 75 rows at column mux 4 (mem 13)
  std::vector<hb_op> up1 = stream(17, pair_element({6}, 1, 0, 0, 0));
  std::vector<hb_op> up2 = stream(17, pair_element({6}, 2, 0, 0, 0));
  std::vector<hb_op> across = stream(17, pair_element({6}, 0, 1, 0, 0));
  bool none = true;
  for (const hb_op& op : across) none = none && !op.partner;
  check(op_at(up1, 98, 0)->partner && op_at(up1, 98, 0)->partner_row == 99 &&
            !op_at(up1, 99, 0)->partner && op_at(up2, 97, 0)->partner_row == 99 &&
            !op_at(up2, 98, 0)->partner && !op_at(up2, 99, 0)->partner && none,
        "last rows and column mux 1 on 100 rows");
  std::vector<hb_op> wrap = stream(13, pair_element({6}, 0, 1, 0, 0));
  std::vector<hb_op> corner = stream(13, pair_element({6}, 1, 1, 0, 0));
  int partnered = 0;
  for (const hb_op& op : wrap) partnered += op.partner;
  const hb_op* last = op_at(wrap, 74, 3);
  check(last->partner && last->partner_row == 74 && last->partner_position == 0 &&
            last->partner_addr == hb_scramble(hb_cfg_large::mems[13], 74u << 2) &&
            partnered == 300 && op_at(corner, 73, 3)->partner_row == 74 &&
            op_at(corner, 73, 3)->partner_position == 0 && !op_at(corner, 74, 0)->partner,
        "wrap within the row and the last row at column mux 4 on 75 rows");
  std::vector<hb_op> same = stream(13, pair_element({6, 7}, 0, 0, 0, 0));
  none = true;
  for (const hb_op& op : same) none = none && !op.partner;
  check(none, "PROW 0 with PCOL 0 has no secondary access");
  std::vector<hb_op> single = stream(12, pair_element({6, 7}, 1, 1, 0, 0));
  none = true;
  for (const hb_op& op : single) none = none && !op.partner;
  check(none, "a single-port memory never has a secondary access");

  // One-wordline and neighbor-wordline modes with hammer, looped over the rows
  for (int amode = 1; amode <= 2; ++amode) {
    model.reset();
    model.param_write(2, 3);
    hb_element looped = hb_element::decode(pair_element({6}, 1, 0, 0, 0));
    looped.amode = amode;
    looped.hammer = 2;
    looped.loop = 1;
    looped.lcount = 14;
    looped.end = 1;
    model.prog_write(0, looped.encode());
    std::vector<hb_op> ops = model.op_stream(17, HB_ALG_USER);
    size_t expected = amode == 1 ? 3u * 100 : 3u * 198;
    bool ok = ops.size() == expected && partners_follow(hb_cfg_large::mems[17], ops, 1, 0);
    for (size_t k = 0; k < ops.size() && ok; ++k) {
      int t = static_cast<int>(ops[k].iteration);
      ok = amode == 1 ? ops[k].row == t : (ops[k].row == t - 1 || ops[k].row == t + 1);
      ok = ok && ops[k].pass == k % 3 && (k % 3 == 0 || ops[k].partner == ops[k - 1].partner);
    }
    check(ok, "partner follows AMODE " + std::to_string(amode) + " with hammer 3 on 100 rows");
  }

  // Data per coordinates: row stripes without twist on mem 13
  std::vector<hb_op> stripes = stream(13, pair_element({6, 7}, 1, 0, 0, 1, 2));
  hb_word ones = hb_word::ones(20);
  const hb_op* even = op_at(stripes, 4, 2);
  const hb_op* odd = op_at(stripes, 5, 2);
  check(even->data == hb_word() && even->partner_data == hb_word() && odd->data == ones &&
            odd->partner_data == ones && even->form == 0 && even[1].form == 1,
        "pair data from each word's own coordinates with PPOL and SPOL");

  // Slots: a pair takes one
  model.reset();
  model.prog_write(0, pair_element({0, 6, 7, 4}, 1, 0, 0, 0, 0, 0, 0, true));
  check(model.element_slots(13, HB_ALG_USER, 0, model.bounds(13)) ==
            std::vector<uint64_t>{6u * 300},
        "W, P0, P1 and RWC take 1, 1, 1 and L+1 slots at L = 2");
}

static void test_pair_execution() {
  hb_ref_model model(hb_cfg_large::build, table(hb_cfg_large::mems));
  model.prog_write(0, element({0}));
  model.prog_write(1, pair_element({6}, 1, 0, 0, 0));
  model.prog_write(2, pair_element({2, 7}, 1, 1, 0, 0, 0, 0, 0, true));
  auto run_with = [&](int mem, const hb_cell& cell) {
    hb_mem_model memory(hb_cfg_large::mems[mem], 2, 2);
    memory.fill(0);
    hb_fault stuck;
    stuck.kind = hb_fault_kind::stuck_at;
    stuck.victim = cell;
    stuck.value = 1;
    memory.inject(stuck);
    std::vector<hb_mem_model*> memories(model.memories(), nullptr);
    memories[mem] = &memory;
    hb_run_result result = model.run(single(model, mem, HB_ALG_USER), memories);
    check(memory.same_word_cycles() == 0, "no cycle with both ports on one word");
    return result.mems[mem];
  };
  const hb_mem_cfg& cfg = hb_cfg_large::mems[13];
  auto pin = [&](int row, int position) {
    return hb_scramble(cfg, (static_cast<uint32_t>(row) << cfg.caw) | static_cast<uint32_t>(position));
  };

  // Word (7, 2) bit 2 stuck at 1
  hb_mem_result middle = run_with(13, {7, hb_bitline(cfg, 2, 2)});
  bool ok = middle.count == 3 && middle.fails.size() == 3 && middle.ops == 4u * 300 &&
            middle.slots == 4u * 300;
  if (ok) {
    const hb_fail& primary = middle.fails[0];
    const hb_fail& secondary = middle.fails[1];
    const hb_fail& plain = middle.fails[2];
    ok = primary.element == 1 && primary.op_index == 0 && primary.addr == pin(7, 2) &&
         primary.pair_read && primary.row == static_cast<int>(pin(8, 2) >> cfg.caw) &&
         primary.bits == word_of(4) && secondary.element == 2 && secondary.op_index == 1 &&
         secondary.addr == pin(7, 2) && secondary.pair_read &&
         secondary.row == static_cast<int>(pin(6, 1) >> cfg.caw) && plain.element == 2 &&
         plain.op_index == 0 && !plain.pair_read &&
         plain.row == static_cast<int>(pin(7, 2) >> cfg.caw) && plain.sequence == 2;
  }
  check(ok, "pair fails: the address read, the operation index and the row written");

  // Last row: no partner for the form-0 pair, whose read then takes its own row
  hb_mem_result top = run_with(13, {74, hb_bitline(cfg, 0, 1)});
  check(top.count == 3 && top.fails[0].pair_read && top.fails[0].addr == pin(74, 1) &&
            top.fails[0].row == static_cast<int>(pin(74, 1) >> cfg.caw) &&
            top.fails[1].addr == pin(74, 1) &&
            top.fails[1].row == static_cast<int>(pin(73, 0) >> cfg.caw),
        "a pair read without its partner write takes the current row");

  // Row 0 is never a partner, so a form-1 pair never reads it
  hb_mem_result bottom = run_with(13, {0, hb_bitline(cfg, 0, 1)});
  check(bottom.count == 2 && !bottom.fails[1].pair_read, "no pair reads row 0 as a partner");

  // Single-port memory 12: P0 is a read and P1 a write of the current word
  const hb_mem_cfg& plain_cfg = hb_cfg_large::mems[12];
  hb_mem_result one_port = run_with(12, {7, hb_bitline(plain_cfg, 2, 1)});
  check(one_port.count == 2 && !one_port.fails[0].pair_read && one_port.fails[0].op_index == 0 &&
            one_port.fails[0].element == 1 && one_port.fails[1].element == 2 &&
            one_port.fails[0].row == static_cast<int>(one_port.fails[0].addr >> plain_cfg.caw),
        "pairs on a single-port memory are plain reads and writes");
}

static void test_twoport_march() {
  const std::vector<uint64_t>& program = hb_ref_model::builtin(HB_ALG_TWOPORT);
  const int ops[6][4] = {{0, 6, 7, -1}, {2, 7, 6, 1}, {3, 7, 6, 0},
                         {2, 1, -1, -1}, {3, 0, -1, -1}, {2, -1, -1, -1}};
  const int fields[6][5] = {{0, 0, 1, 0, 0}, {0, 1, 0, 0, 0}, {0, 2, 0, 1, 1},
                            {1, 0, 0, 0, 0}, {1, 0, 0, 0, 0}, {0, 0, 0, 0, 0}};
  bool table_ok = program.size() == 6;
  for (size_t e = 0; e < program.size() && table_ok; ++e) {
    hb_element decoded = hb_element::decode(program[e]);
    int nops = 0;
    while (nops < 4 && ops[e][nops] >= 0) ++nops;
    table_ok = decoded.nops == nops && decoded.dir == fields[e][0] && decoded.prow == fields[e][1] &&
               decoded.pcol == fields[e][2] && decoded.ppol == fields[e][3] &&
               decoded.spol == fields[e][4] && decoded.bg == 1 && decoded.amode == 0 &&
               decoded.pause == 0 && decoded.hammer == 0 && decoded.end == (e == 5);
    for (int k = 0; k < nops; ++k)
      table_ok = table_ok && decoded.op_kind[k] == ops[e][k] >> 1 &&
                 decoded.op_inv[k] == (ops[e][k] & 1);
  }
  check(table_ok, "ALG 12 element table");

  // Fault-free runs, cycle bound, and pairs that change no cell
  for (const build_entry& entry : builds()) {
    hb_ref_model model(entry.build, entry.mems);
    hb_ref_model plain(entry.build, entry.mems);
    for (size_t e = 0; e < program.size(); ++e) {
      hb_element decoded = hb_element::decode(program[e]);
      hb_element stripped = decoded;
      stripped.nops = 0;
      for (int k = 0; k < decoded.nops; ++k) {
        if (decoded.op_kind[k] == 3) continue;
        stripped.op_kind[stripped.nops] = decoded.op_kind[k];
        stripped.op_inv[stripped.nops] = decoded.op_inv[k];
        ++stripped.nops;
      }
      plain.prog_write(static_cast<int>(e), stripped.encode());
    }
    bool passes = true;
    bool bound = true;
    bool unchanged = true;
    for (int m = 0; m < model.memories(); ++m) {
      const hb_mem_cfg& cfg = entry.mems[m];
      if (cfg.depth > 2048) continue;
      uint64_t n = static_cast<uint64_t>(cfg.depth);
      std::vector<uint64_t> slots = model.element_slots(m, HB_ALG_TWOPORT, 0, model.bounds(m));
      uint64_t total = 0;
      for (uint64_t value : slots) total += value;
      bound = bound && model.op_stream(m, HB_ALG_TWOPORT).size() == 16 * n && total == 16 * n;

      hb_mem_model memory(cfg, entry.build.spare_rows, entry.build.spare_cols);
      memory.randomize(40 + m);
      hb_mem_model copy = memory;
      std::vector<hb_mem_model*> memories(model.memories(), nullptr);
      memories[m] = &memory;
      hb_run_result result = model.run(single(model, m, HB_ALG_TWOPORT), memories);
      passes = passes && result.pass && memory.same_word_cycles() == 0 &&
               result.mems[m].ops == 16 * n;
      memories[m] = &copy;
      plain.run(single(plain, m, HB_ALG_USER), memories);
      for (int r = 0; r < cfg.rows && unchanged; ++r)
        for (int c = 0; c < cfg.width * cfg.cmux && unchanged; ++c)
          unchanged = memory.stored({r, c}) == copy.stored({r, c});
    }
    check(passes, std::string(entry.name) + ": ALG 12 passes on fault-free memories");
    check(bound, std::string(entry.name) + ": ALG 12 is 16N operations and 16N slots");
    check(unchanged, std::string(entry.name) + ": ALG 12 pairs change no cell of a good memory");
  }

  // The checkerboard is physical: stored values alternate whatever the twist (mem 3, twist 2)
  hb_ref_model model(hb_cfg_large::build, table(hb_cfg_large::mems));
  model.prog_write(0, pair_element({6}, 1, 0, 0, 0, 1, 0, 0, true));
  const hb_mem_cfg& cfg = hb_cfg_large::mems[3];
  hb_mem_model memory(cfg, 2, 2);
  memory.fill(0);
  std::vector<hb_mem_model*> memories(model.memories(), nullptr);
  memories[3] = &memory;
  model.run(single(model, 3, HB_ALG_USER), memories);
  int phase = memory.stored({1, 0}) ^ 1;
  bool board = true;
  for (int r = 1; r < cfg.rows; ++r)
    for (int c = 0; c < cfg.width * cfg.cmux; ++c)
      board = board && memory.stored({r, c}) == ((r + c + phase) & 1);
  check(board, "partner writes store the physical checkerboard on a twisted memory");
}

static void test_twoport_repair() {
  hb_ref_model model(hb_cfg_large::build, table(hb_cfg_large::mems));
  const int mem = 6;
  const hb_mem_cfg& cfg = hb_cfg_large::mems[mem];
  hb_repair_alloc alloc(model, mem, HB_ALG_TWOPORT);
  hb_spare_set none(4);
  auto solved = [&](const hb_fault& fault, std::vector<hb_fail_cell>& cells, hb_alloc_result& result) {
    hb_mem_model memory(cfg, 2, 2);
    memory.fill(0);
    memory.inject(fault);
    cells = alloc.fail_cells(memory, none);
    result = alloc.solve(memory, none);
    hb_repair_check whole = alloc.check(memory, none);
    return result.repairable && alloc.check(memory, result.entries).pass && !whole.pass &&
           whole.cells == cells;
  };
  std::vector<hb_fail_cell> cells;
  hb_alloc_result result;

  hb_fault rows;
  rows.kind = hb_fault_kind::wordline_short;
  rows.aggressor = {20, -1};
  rows.victim = {21, -1};
  bool repaired = solved(rows, cells, result);
  bool at_row = !cells.empty();
  for (const hb_fail_cell& cell : cells) at_row = at_row && cell.row == 20;
  check(repaired && at_row && result.entries[0].valid && result.entries[0].target == 20,
        "wordline short: fail cells on the written row, a spare row there repairs it");

  hb_fault cols;
  cols.kind = hb_fault_kind::bitline_short;
  cols.aggressor = {-1, hb_bitline(cfg, 5, 1)};
  cols.victim = {-1, hb_bitline(cfg, 5, 2)};
  repaired = solved(cols, cells, result);
  bool on_bit = cells.size() > 2;
  for (const hb_fail_cell& cell : cells) on_bit = on_bit && cell.bit == 5;
  check(repaired && on_bit && result.entries[2].valid && result.entries[2].target == 5,
        "bitline short: fail cells in the failing bit, a spare column repairs it");

  hb_fault disturb;
  disturb.kind = hb_fault_kind::read_disturb;
  disturb.victim = {30, hb_bitline(cfg, 7, 0)};
  disturb.aggressor = {31, hb_bitline(cfg, 7, 0)};
  repaired = solved(disturb, cells, result);
  bool cell_ok = !cells.empty();
  for (const hb_fail_cell& cell : cells) cell_ok = cell_ok && (cell.row == 31 || cell.row == 30) && cell.bit == 7;
  check(repaired && cell_ok, "read disturb: fail cells at the aggressor's row in the victim's bit, repaired");

  // A bitline short on bit 0 fails the pair reads of the spare rows under test
  hb_fault under;
  under.kind = hb_fault_kind::bitline_short;
  under.aggressor = {-1, 0};
  under.victim = {-1, 0};
  hb_mem_model memory(cfg, 2, 2);
  memory.fill(0);
  memory.inject(under);
  hb_spare_test test(cfg, 2, 2, none);
  hb_mem_model copy = memory;
  hb_apply_spares(test.image(1), 2, copy);
  std::vector<hb_mem_model*> memories(model.memories(), nullptr);
  memories[mem] = &copy;
  hb_run_cfg run_cfg = single(model, mem, HB_ALG_TWOPORT);
  run_cfg.max_fails = 1u << 16;
  hb_run_result run = model.run(run_cfg, memories);
  int on_spares = 0;
  for (const hb_fail& fail : run.mems[mem].fails)
    on_spares += fail.pair_read && (fail.addr >> cfg.caw) < 2 && fail.bits.bit(0);
  hb_spare_records records = alloc.spare_test(memory, none);
  bool clean = true;
  for (const hb_spare_record& record : records) clean = clean && record.tested && record.clean();
  check(on_spares > 0 && clean, "the spare test records no pair read");

  // Single-port memory 12 under ALG 12: the restricted retest equals the whole run
  hb_repair_alloc plain(model, 12, HB_ALG_TWOPORT);
  hb_mem_model single_port(hb_cfg_large::mems[12], 2, 2);
  single_port.fill(0);
  hb_fault stuck;
  stuck.kind = hb_fault_kind::stuck_at;
  stuck.victim = {9, 5};
  stuck.value = 1;
  single_port.inject(stuck);
  std::vector<hb_fail_cell> restricted = plain.fail_cells(single_port, none);
  check(!restricted.empty() && restricted == plain.check(single_port, none).cells,
        "ALG 12 retest cells on a single-port memory equal the whole run");
}

static void test_deferred_pairs() {
  hb_ref_model small(hb_cfg_small::build, table(hb_cfg_small::mems));
  const int mem = 5;
  const hb_mem_cfg& cfg = hb_cfg_small::mems[mem];
  hb_repair_alloc alloc(small, mem, HB_ALG_TWOPORT);
  hb_spare_set none(1);
  auto rows_of = [](const std::vector<hb_fail_cell>& cells) {
    std::set<int> rows;
    for (const hb_fail_cell& cell : cells) rows.insert(cell.row);
    return rows;
  };
  auto any_cover = [](const std::vector<hb_fail_cell>& cells, int spares, int spare_rows) {
    hb_spare_set trial(spares);
    std::vector<bool> fresh(spares, false);
    return hb_each_cover(trial, fresh, spare_rows, cells, hb_spare_records(spares), -1,
                         [](const hb_spare_set&, const std::vector<bool>&) { return true; });
  };

  // Stuck cell in row 33
  hb_mem_model cell(cfg, 1, 0);
  hb_fault stuck;
  stuck.kind = hb_fault_kind::stuck_at;
  stuck.victim = {33, cell.bitline(0, 0)};
  stuck.value = 1;
  cell.inject(stuck);
  bool deferred = false;
  std::vector<hb_fail_cell> first = alloc.first_pass_cells(cell, none, deferred);
  check(deferred && first == std::vector<hb_fail_cell>({{33, 0}}),
        "stuck cell in row 33: pass 1 takes row 33 only and defers the pair reads");
  hb_alloc_result fixed = alloc.solve(cell, none);
  check(fixed.repairable && fixed.deferred && fixed.passes == 2 && fixed.entries[0].valid &&
            fixed.entries[0].target == 33,
        "stuck cell in row 33: one spare row on row 33, clean in pass 2");
  std::vector<hb_fail_cell> single_pass = alloc.fail_cells(cell, none);
  check(rows_of(single_pass) == std::set<int>({31, 33, 35}) && !any_cover(single_pass, 1, 1) &&
            any_cover(single_pass, 3, 3),
        "stuck cell in row 33 without REPAIR_EN: rows 31, 33 and 35, three spare rows");

  // Without REPAIR_EN the one pass takes every fail, pair reads at the written row
  hb_repair_check whole = alloc.check(cell, none);
  check(!whole.pass && whole.cells == single_pass,
        "the single pass's cells are those of every fail of the run");

  // Wordline short of row 5 with itself
  hb_mem_model shorted(cfg, 1, 0);
  hb_fault wordline;
  wordline.kind = hb_fault_kind::wordline_short;
  wordline.aggressor = {5, -1};
  wordline.victim = {5, -1};
  shorted.inject(wordline);
  first = alloc.first_pass_cells(shorted, none, deferred);
  std::set<int> pair_rows = rows_of(alloc.fail_cells(shorted, none));
  hb_alloc_result short_fix = alloc.solve(shorted, none);
  check(first.empty() && deferred && pair_rows == std::set<int>({5}) && short_fix.repairable &&
            short_fix.passes == 3 && short_fix.entries[0].valid && short_fix.entries[0].target == 5,
        "wordline short of row 5: nothing in pass 1, spare row on row 5 in pass 2, clean pass 3");

  // A spare row that goes bad after the spare test leaves the memory failing in every retest.
  // With only pair reads in pass 1 the memory may run to pass R+C+2, otherwise to R+C+1.
  hb_fault spare_bit;
  spare_bit.kind = hb_fault_kind::stuck_at;
  spare_bit.victim = {cfg.rows, shorted.bitline(3, 0)};
  spare_bit.value = 1;
  shorted.inject(spare_bit);
  hb_spare_records clean(1);
  clean[0].tested = true;
  hb_alloc_result limit = alloc.solve(shorted, none, clean);
  check(!limit.repairable && !limit.clean_without_entry && limit.deferred && limit.deepest == 3,
        "pair-read fails only in pass 1 and a spare row that goes bad: unrepairable in pass 3");
  cell.inject(spare_bit);
  hb_alloc_result plain_limit = alloc.solve(cell, none, clean);
  hb_mem_model march = cell;
  hb_repair_alloc march_alloc(small, mem);
  hb_alloc_result march_limit = march_alloc.solve(march, none, clean);
  check(!plain_limit.repairable && plain_limit.deferred && plain_limit.deepest == 2 &&
            !march_limit.repairable && !march_limit.deferred && march_limit.deepest == 2,
        "a cell fault that pass 1 takes: unrepairable in pass 2 with or without pair reads");

  // The large build's column-mux-1 register file: the same two faults
  hb_ref_model large(hb_cfg_large::build, table(hb_cfg_large::mems));
  const int large_mem = 17;
  hb_repair_alloc large_alloc(large, large_mem, HB_ALG_TWOPORT);
  hb_spare_set large_none(4);
  hb_mem_model large_cell(hb_cfg_large::mems[large_mem], 2, 2);
  stuck.victim = {33, large_cell.bitline(0, 0)};
  large_cell.inject(stuck);
  hb_alloc_result large_fixed = large_alloc.solve(large_cell, large_none);
  int used = 0;
  for (const hb_repair_entry& e : large_fixed.entries) used += e.valid;
  check(large_fixed.repairable && large_fixed.passes == 2 && used == 1,
        "large mem 17 stuck cell in row 33: one spare, clean in pass 2");
  std::vector<hb_fail_cell> large_single = large_alloc.fail_cells(large_cell, large_none);
  check(rows_of(large_single) == std::set<int>({31, 33, 35}) && any_cover(large_single, 4, 2),
        "large mem 17 stuck cell without REPAIR_EN: rows 31, 33 and 35, covered by the spares");
  hb_mem_model large_short(hb_cfg_large::mems[large_mem], 2, 2);
  large_short.inject(wordline);
  hb_alloc_result large_short_fix = large_alloc.solve(large_short, large_none);
  check(large_short_fix.repairable && large_short_fix.deferred && large_short_fix.passes == 3 &&
            large_short_fix.entries[0].valid && large_short_fix.entries[0].target == 5,
        "large mem 17 wordline short of row 5: spare row on row 5 in pass 2, clean pass 3");

  // BIRA_EN without REPAIR_EN on large8 mem 3 (column mux 4): the cover of the single pass
  // hides every fail of a second run
  hb_ref_model eight(hb_cfg_large8::build, table(hb_cfg_large8::mems));
  const int eight_mem = 3;
  hb_repair_alloc eight_alloc(eight, eight_mem, HB_ALG_TWOPORT);
  hb_mem_model eight_cell(hb_cfg_large8::mems[eight_mem], 2, 2);
  stuck.victim = {33, eight_cell.bitline(4, 1)};
  eight_cell.inject(stuck);
  std::vector<hb_fail_cell> eight_cells = eight_alloc.fail_cells(eight_cell, large_none);
  hb_spare_set cover(4);
  std::vector<bool> fresh(4, false);
  bool found = hb_each_cover(cover, fresh, 2, eight_cells, hb_spare_records(4), -1,
                             [](const hb_spare_set&, const std::vector<bool>&) { return true; });
  check(found && rows_of(eight_cells).size() > 1 && eight_alloc.check(eight_cell, cover).pass,
        "large8 mem 3 stuck cell without REPAIR_EN: the one-pass cover repairs every fail");

  // Cells on pin rows 33 and 40 take both spare rows in pass 1, and bitline shorts in bits 3
  // and 9 both spare columns in pass 2
  hb_mem_model mixed(hb_cfg_large8::mems[eight_mem], 2, 2);
  const int bits[2][3] = {{0, 5, 12}, {1, 6, 13}};
  for (int k = 0; k < 2; ++k)
    for (int bit : bits[k]) {
      int row;
      int position;
      mixed.physical((static_cast<uint32_t>(k ? 40 : 33) << hb_cfg_large8::mems[eight_mem].caw), row,
                     position);
      stuck.victim = {row, mixed.bitline(bit, position)};
      mixed.inject(stuck);
    }
  for (int bit : {3, 9}) {
    hb_fault bitline;
    bitline.kind = hb_fault_kind::bitline_short;
    bitline.aggressor = {-1, mixed.bitline(bit, 1)};
    bitline.victim = {-1, mixed.bitline(bit, 2)};
    mixed.inject(bitline);
  }
  hb_alloc_result both = eight_alloc.solve(mixed, large_none);
  std::set<int> row_targets;
  std::set<int> col_targets;
  for (int s = 0; s < 4; ++s)
    if (both.entries[s].valid) (s < 2 ? row_targets : col_targets).insert(both.entries[s].target);
  check(both.repairable && both.passes == 3 && row_targets == std::set<int>({33, 40}) &&
            col_targets == std::set<int>({3, 9}),
        "large8 mem 3 cells and bitline shorts: rows 33 and 40, then bits 3 and 9, clean pass 3");
}

static void test_port_classes() {
  bool empty = true;
  bool ok = true;
  for (const build_entry& entry : builds()) {
    for (const hb_mem_cfg& cfg : entry.mems) {
      for (int c = 0; c < HB_FAULT_CLASSES; ++c) {
        hb_fault_class fault_class = static_cast<hb_fault_class>(c);
        if (!hb_port_class(fault_class)) continue;
        std::vector<hb_fault> list = hb_class_faults(cfg, fault_class, "sorrel", 40, hb_class_limits());
        if (cfg.ports != 2) {
          empty = empty && list.empty();
          continue;
        }
        std::set<std::string> labels;
        hb_mem_model memory(cfg, entry.build.spare_rows, entry.build.spare_cols);
        for (const hb_fault& fault : list) {
          labels.insert(fault.label);
          ok = ok && !throws(memory, fault);
          if (fault_class == hb_fault_class::decoder_read) ok = ok && fault.port == hb_port::read;
          if (fault_class == hb_fault_class::decoder_write) ok = ok && fault.port == hb_port::write;
        }
        // A bitline short list holds every short when the memory has fewer than 40
        int columns = cfg.width * cfg.cmux;
        bool whole = fault_class == hb_fault_class::bitline_short && 3 * columns - 2 < 40;
        bool decoder = fault_class == hb_fault_class::decoder_read ||
                       fault_class == hb_fault_class::decoder_write;
        ok = ok && list.size() == (whole ? static_cast<size_t>(3 * columns - 2) : 40u) &&
             (decoder || labels.size() == list.size()) &&
             hb_class_faults(cfg, fault_class, "sorrel", 40, hb_class_limits())[7].label == list[7].label;
        if (fault_class == hb_fault_class::wordline_short)
          ok = ok && list[0].aggressor.row == 0 && list[2].aggressor.row == cfg.rows - 1;
      }
    }
  }
  check(empty, "port classes are empty on single-port memories");
  check(ok, "port classes: 40 legal faults (distinct for the port-interaction ones), repeatable, edge rows first");
}

// Two-port March detection

namespace {

struct class_tally {
  int injections = 0;
  int missed = 0;
  std::vector<std::string> misses;
};

// Every wordline short, every bitline short, and disturb on every column of the edge rows
// and on random cells of the others
std::vector<hb_fault> port_sample(const hb_mem_cfg& cfg, hb_fault_class fault_class) {
  std::vector<hb_fault> list;
  const int main_cols = cfg.width * cfg.cmux;
  char text[96];
  if (fault_class == hb_fault_class::wordline_short) {
    for (int r = 0; r < cfg.rows; ++r)
      for (int other = r - 1; other <= r + 1; ++other) {
        if (other < 0 || other >= cfg.rows) continue;
        hb_fault fault;
        fault.kind = hb_fault_kind::wordline_short;
        fault.aggressor = {r, -1};
        fault.victim = {other, -1};
        std::snprintf(text, sizeof text, "wordline_short write r%d read r%d", r, other);
        fault.label = text;
        list.push_back(fault);
      }
  } else if (fault_class == hb_fault_class::bitline_short) {
    for (int c = 0; c < main_cols; ++c)
      for (int other = c - 1; other <= c + 1; ++other) {
        if (other < 0 || other >= main_cols) continue;
        hb_fault fault;
        fault.kind = hb_fault_kind::bitline_short;
        fault.aggressor = {-1, c};
        fault.victim = {-1, other};
        std::snprintf(text, sizeof text, "bitline_short write c%d read c%d", c, other);
        fault.label = text;
        list.push_back(fault);
      }
  } else {
    std::vector<hb_cell> victims;
    for (int r : {0, 1, cfg.rows - 2, cfg.rows - 1})
      for (int c = 0; c < main_cols; ++c) victims.push_back({r, c});
    uint64_t state = static_cast<uint64_t>(cfg.aoff) * 7919 + 17;
    for (int k = 0; k < 64; ++k) {
      state = state * 6364136223846793005ull + 1442695040888963407ull;
      victims.push_back({static_cast<int>((state >> 33) % cfg.rows),
                         static_cast<int>((state >> 13) % main_cols)});
    }
    static const int offsets[4][2] = {{-1, 0}, {0, 1}, {1, 0}, {0, -1}};
    for (const hb_cell& victim : victims)
      for (const auto& offset : offsets) {
        hb_cell aggressor = {victim.row + offset[0], victim.col + offset[1]};
        if (aggressor.row < 0 || aggressor.row >= cfg.rows || aggressor.col < 0 ||
            aggressor.col >= main_cols)
          continue;
        int bit = victim.col / cfg.cmux;
        int other = aggressor.col / cfg.cmux;
        int position = -1;
        int other_position = -1;
        for (int p = 0; p < cfg.cmux; ++p) {
          if (hb_bitline(cfg, bit, p) == victim.col) position = p;
          if (hb_bitline(cfg, other, p) == aggressor.col) other_position = p;
        }
        if (aggressor.row == victim.row && position == other_position) continue;
        hb_fault fault;
        fault.kind = hb_fault_kind::read_disturb;
        fault.victim = victim;
        fault.aggressor = aggressor;
        std::snprintf(text, sizeof text, "read_disturb r%d c%d by r%d c%d", victim.row,
                      victim.col, aggressor.row, aggressor.col);
        fault.label = text;
        list.push_back(fault);
      }
  }
  return list;
}

}  // namespace

static void test_twoport_detection() {
  const hb_fault_class classes[] = {
      hb_fault_class::wordline_short,      hb_fault_class::bitline_short,
      hb_fault_class::read_disturb,        hb_fault_class::decoder_read,
      hb_fault_class::decoder_write,       hb_fault_class::stuck_at,
      hb_fault_class::transition,          hb_fault_class::decoder,
      hb_fault_class::coupling_inversion,  hb_fault_class::coupling_idempotent,
  };
  std::map<std::string, class_tally> tallies;
  int memories_checked = 0;
  for (const build_entry& entry : builds()) {
    // Large8's register files are rows 3 and 6 of the large table, which run below
    if (std::string(entry.name) == "large8") {
      for (int m = 0; m < static_cast<int>(entry.mems.size()); ++m)
        if (entry.mems[m].ports == 2)
          check(same_row(entry.mems[m], hb_cfg_large::mems[m]),
                where(entry, m) + " has the table row of large mem " + std::to_string(m));
      continue;
    }
    hb_ref_model model(entry.build, entry.mems);
    for (int m = 0; m < model.memories(); ++m) {
      const hb_mem_cfg& cfg = entry.mems[m];
      if (cfg.ports != 2) continue;
      ++memories_checked;
      hb_mem_model memory(cfg, entry.build.spare_rows, entry.build.spare_cols);
      uint64_t seed = 500;
      for (hb_fault_class fault_class : classes) {
        bool sampled = fault_class == hb_fault_class::wordline_short ||
                       fault_class == hb_fault_class::bitline_short ||
                       fault_class == hb_fault_class::read_disturb;
        hb_class_limits limits;
        std::vector<hb_fault> faults =
            sampled ? port_sample(cfg, fault_class)
                    : hb_class_faults(cfg, fault_class, "twoport", 96, limits);
        class_tally& tally = tallies[hb_fault_class_name(fault_class)];
        for (const hb_fault& fault : faults) {
          ++tally.injections;
          if (detects(model, m, HB_ALG_TWOPORT, memory, fault, ++seed)) continue;
          ++tally.missed;
          tally.misses.push_back(where(entry, m) + " (" + std::to_string(cfg.depth) + "x" +
                                 std::to_string(cfg.width) + " cmux " + std::to_string(cfg.cmux) +
                                 " layout " + std::to_string(cfg.layout) + " twist " +
                                 std::to_string(cfg.twist) + "): " + fault.label +
                                 ", initial contents randomize(" + std::to_string(seed) + ")");
        }
      }
    }
  }
  check(memories_checked == 7,
        "ALG 12 check covers the seven two-port memories of the large and small builds");
  for (hb_fault_class fault_class : classes) {
    const class_tally& tally = tallies[hb_fault_class_name(fault_class)];
    std::printf("INFO  ALG 12 class %-20s %5d injections, %d missed\n",
                hb_fault_class_name(fault_class), tally.injections, tally.missed);
    for (size_t k = 0; k < tally.misses.size() && k < 20; ++k)
      std::printf("INFO    missed on %s\n", tally.misses[k].c_str());
    check(tally.injections > 0 && tally.missed == 0,
          std::string("ALG 12 detects every ") + hb_fault_class_name(fault_class) +
              " injection on the two-port memories");
  }
}

int main(int argc, char** argv) {
  // Names on the command line run those tests only
  std::set<std::string> only(argv + 1, argv + argc);
  std::set<std::string> known;
  auto run = [&](const char* name, void (*test)()) {
    known.insert(name);
    if (only.empty() || only.count(name)) test();
  };
  run("mapping", test_mapping);
  run("builtins", test_builtins);
  run("march_stream", test_march_stream);
  run("sessions", test_sessions);
  run("program_errors", test_program_errors);
  run("loops", test_loops);
  run("detection", test_detection);
  run("twoport_cycle", test_twoport_cycle);
  run("pair_fields", test_pair_fields);
  run("partner_rule", test_partner_rule);
  run("pair_execution", test_pair_execution);
  run("twoport_march", test_twoport_march);
  run("twoport_repair", test_twoport_repair);
  run("deferred_pairs", test_deferred_pairs);
  run("port_classes", test_port_classes);
  run("twoport_detection", test_twoport_detection);
  run("algorithm_table", test_algorithm_table);
  run("other_faults", test_other_faults);
  run("npsf_roles", test_npsf_roles);
  run("npsf_program", test_npsf_program);
  run("npsf_steps", test_npsf_steps);
  run("npsf_coverage", test_npsf_coverage);
  run("npsf_detection", test_npsf_detection);
  run("npsf_blocked", test_npsf_blocked);
  run("fault_definitions", test_fault_definitions);
  run("class_claims", test_class_claims);
  run("repair", test_repair);
  run("repair_table", test_repair_table);
  run("allocation", test_allocation);
  run("spare_test", test_spare_test);
  run("fault_maps", test_fault_maps);
  run("campaign", test_campaign);
  run("safe_signature", test_safe_signature);
  run("safe_turn", test_safe_turn);
  run("safe_fault_free", test_safe_fault_free);
  run("safe_faults", test_safe_faults);
  run("safe_restore", test_safe_restore);
  for (const std::string& name : only) check(known.count(name) != 0, "no test named " + name);
  std::printf("test_model: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
