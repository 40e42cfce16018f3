// Checks of the harness models on their own, with small stand-ins for the core
#include <cstdio>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "gsc_apb.h"
#include "gsc_axi_l2.h"
#include "gsc_distributor.h"
#include "gsc_ports.h"
#include "gsc_secded.h"

namespace {

int passed = 0;
int failed = 0;

void check(bool ok, const std::string& name, const std::string& detail = "") {
  if (ok) {
    passed++;
    std::printf("PASS %s\n", name.c_str());
  } else {
    failed++;
    std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
  }
}

// Field layouts: a round trip and a few fixed bit positions
void check_layouts() {
  std::mt19937 rng(7);
  bool round_trip = true;
  for (int i = 0; i < 100; i++) {
    gsc::AxiReq req;
    req.aw.id = rng() & 0x7f;
    req.aw.addr = rng();
    req.aw.len = rng() & 0xff;
    req.aw_valid = rng() & 1;
    for (auto& word : req.w_data) word = rng();
    req.w_strb = rng();
    req.w_last = rng() & 1;
    req.ar.addr = rng();
    req.ar.qos = rng() & 0xf;
    req.r_ready = rng() & 1;
    uint32_t bits[14];
    gsc::encode_axi_req(req, bits);
    gsc::AxiReq back = gsc::decode_axi_req(bits);
    round_trip &= back.aw == req.aw && back.ar == req.ar && back.w_data == req.w_data && back.w_strb == req.w_strb &&
                  back.w_last == req.w_last && back.aw_valid == req.aw_valid && back.r_ready == req.r_ready;

    gsc::AxiRsp rsp;
    rsp.b_id = rng() & 0x7f;
    rsp.r_id = rng() & 0x7f;
    for (auto& word : rsp.r_data) word = rng();
    rsp.r_last = rng() & 1;
    rsp.aw_ready = rng() & 1;
    uint32_t rsp_bits[9];
    gsc::encode_axi_rsp(rsp, rsp_bits);
    gsc::AxiRsp rsp_back = gsc::decode_axi_rsp(rsp_bits);
    round_trip &= rsp_back.b_id == rsp.b_id && rsp_back.r_id == rsp.r_id && rsp_back.r_data == rsp.r_data &&
                  rsp_back.r_last == rsp.r_last && rsp_back.aw_ready == rsp.aw_ready;
  }
  check(round_trip, "layout: AXI request and response round trip");

  gsc::AxiRsp last_only;
  last_only.r_last = true;
  uint32_t bits[9];
  gsc::encode_axi_rsp(last_only, bits);
  gsc::AxiRsp aw_only;
  aw_only.aw_ready = true;
  uint32_t aw_bits[9];
  gsc::encode_axi_rsp(aw_only, aw_bits);
  check(bits[0] == 1 && (aw_bits[8] >> 23) == 1, "layout: axi_rsp_t end fields at bits 0 and 279");

  gsc::DescBits desc;
  desc.entry_pc = 0x1000;
  desc.invalidate = true;
  uint32_t desc_bits[5];
  gsc::encode_desc(desc, desc_bits);
  check(desc_bits[0] == 0x1000 && desc_bits[4] == (1u << 6), "layout: cta_desc_t entry_pc low, invalidate at bit 134");
}

// A small AXI master that sends reads and writes and checks the data
struct Master {
  std::mt19937_64 rng{11};
  std::map<uint32_t, uint32_t> mirror;
  std::deque<gsc::AxiAx> ar_queue, aw_queue;
  std::deque<std::pair<gsc::Line, uint32_t>> w_queue;
  std::map<unsigned, std::deque<uint32_t>> reads_open;  // id to line addresses
  std::map<unsigned, unsigned> beat_of;
  unsigned writes_open = 0;
  unsigned data_errors = 0, extra_responses = 0, error_beats = 0;
  unsigned w_beats_left = 0;
  gsc::AxiReq req;
};

void check_l2() {
  gsc::AxiL2 l2(3);
  l2.config().latency = 30;
  l2.config().jitter = 20;
  l2.add_error_region({0x8000, 0x80, 2, true, false, false});
  Master master;

  // Lines 0x0000 to 0x1f80 hold their own address
  for (uint32_t addr = 0; addr < 0x2000; addr += 4) {
    l2.write32(addr, addr);
    master.mirror[addr] = addr;
  }
  uint32_t next_write_line = 0x4000;
  std::set<uint32_t> write_lines_open;
  uint64_t cycle = 0;
  unsigned reads_sent = 0, reads_done = 0, writes_sent = 0, writes_done = 0;
  gsc::AxiRsp rsp;

  for (; cycle < 20000; cycle++) {
    // Transfers at this edge are judged on the values driven before it
    gsc::AxiReq req = master.req;
    gsc::AxiRsp next = l2.step(req, cycle);
    if (req.ar_valid && rsp.ar_ready) master.req.ar_valid = false;
    if (req.aw_valid && rsp.aw_ready) master.req.aw_valid = false;
    if (req.w_valid && rsp.w_ready) master.req.w_valid = false;
    if (rsp.r_valid && req.r_ready) {
      auto& open = master.reads_open[rsp.r_id];
      if (open.empty()) {
        master.extra_responses++;
      } else {
        unsigned beat = master.beat_of[rsp.r_id]++;
        uint32_t base = open.front() + 32 * beat;
        if (rsp.r_resp) master.error_beats++;
        else
          for (unsigned word = 0; word < 8; word++)
            if (rsp.r_data[word] != master.mirror[base + 4 * word]) master.data_errors++;
        if (rsp.r_last != (beat == 3)) master.data_errors++;
        if (rsp.r_last) {
          open.pop_front();
          master.beat_of[rsp.r_id] = 0;
          reads_done++;
        }
      }
    }
    if (rsp.b_valid && req.b_ready) {
      if (!master.writes_open) master.extra_responses++;
      else master.writes_open--;
      writes_done++;
    }
    rsp = next;

    // New work while the channels are free
    if (!master.req.ar_valid && reads_sent < 300) {
      unsigned id = master.rng() % 68;
      uint32_t line = (master.rng() % 64) * 128;
      if (reads_sent % 50 == 7) line = 0x8000;  // error region
      master.req.ar = gsc::AxiAx{};
      master.req.ar.id = id;
      master.req.ar.addr = line;
      master.req.ar.len = 3;
      master.req.ar.size = 5;
      master.req.ar.burst = 1;
      master.req.ar_valid = true;
      master.reads_open[id].push_back(line);
      reads_sent++;
    }
    if (!master.req.aw_valid && !master.w_beats_left && writes_sent < 100) {
      uint32_t line = next_write_line;
      next_write_line += 128;
      master.req.aw = gsc::AxiAx{};
      master.req.aw.addr = line;
      master.req.aw.len = 3;
      master.req.aw.size = 5;
      master.req.aw.burst = 1;
      master.req.aw_valid = true;
      master.w_beats_left = 4;
      master.writes_open++;
      writes_sent++;
      for (unsigned beat = 0; beat < 4; beat++) {
        gsc::Line data;
        for (unsigned word = 0; word < 8; word++) data[word] = static_cast<uint32_t>(master.rng());
        uint32_t strb = static_cast<uint32_t>(master.rng());
        for (unsigned word = 0; word < 8; word++) {
          uint32_t addr = line + 32 * beat + 4 * word;
          uint32_t value = master.mirror[addr];
          for (unsigned byte = 0; byte < 4; byte++)
            if ((strb >> (4 * word + byte)) & 1)
              value = (value & ~(0xffu << (8 * byte))) | (data[word] & (0xffu << (8 * byte)));
          master.mirror[addr] = value;
        }
        master.w_queue.push_back({data, strb});
      }
    }
    if (!master.req.w_valid && !master.w_queue.empty()) {
      master.req.w_data = master.w_queue.front().first;
      master.req.w_strb = master.w_queue.front().second;
      master.w_queue.pop_front();
      master.req.w_last = --master.w_beats_left == 0;
      master.req.w_valid = true;
    }
    master.req.r_ready = true;
    master.req.b_ready = true;
    if (reads_done == 300 && writes_done == 100 && l2.idle()) break;
  }

  check(reads_done == 300 && writes_done == 100, "L2: every request answered",
        std::to_string(reads_done) + " reads, " + std::to_string(writes_done) + " writes");
  check(master.data_errors == 0 && master.extra_responses == 0, "L2: read data, WLAST and RLAST",
        std::to_string(master.data_errors) + " bad beats");
  check(master.error_beats == 6 * 4, "L2: error region answered with SLVERR", std::to_string(master.error_beats));
  bool written = true;
  for (uint32_t addr = 0x4000; addr < 0x4000 + 100 * 128; addr += 4) written &= l2.read32(addr) == master.mirror[addr];
  check(written, "L2: byte strobes");
  check(l2.errors().empty(), "L2: clean traffic raises no protocol error",
        l2.errors().empty() ? "" : l2.errors().front());
  check(l2.stats().max_reads_outstanding > 8, "L2: reads overlap",
        std::to_string(l2.stats().max_reads_outstanding));
}

// The protocol checks fire on a bad burst and on a dropped request
void check_l2_violations() {
  gsc::AxiL2 l2(5);
  l2.config().ar_ready_pct = 100;
  gsc::AxiReq req;
  req.ar.id = 3;
  req.ar.addr = 0x100;
  req.ar.len = 0;
  req.ar.size = 5;
  req.ar.burst = 1;
  req.ar_valid = true;
  req.r_ready = true;
  l2.step(gsc::AxiReq{}, 0);
  l2.step(req, 1);
  check(!l2.errors().empty(), "L2: single-beat read is reported");

  gsc::AxiL2 drop(6);
  drop.config().aw_ready_pct = 0;
  gsc::AxiReq aw;
  aw.aw.addr = 0x200;
  aw.aw.len = 3;
  aw.aw.size = 5;
  aw.aw.burst = 1;
  aw.aw_valid = true;
  drop.step(aw, 0);
  drop.step(gsc::AxiReq{}, 1);
  check(!drop.errors().empty(), "L2: AW dropped before AWREADY is reported");

  gsc::AxiL2 order(8);
  order.config().ar_ready_pct = 100;
  order.config().aw_ready_pct = 100;
  gsc::AxiReq write = aw;
  order.step(gsc::AxiReq{}, 0);
  order.step(write, 1);
  gsc::AxiReq read;
  read.ar = aw.aw;
  read.ar.id = 1;
  read.ar_valid = true;
  order.step(read, 2);
  check(!order.errors().empty(), "L2: read of a line with a write outstanding is reported");

  // One beat with the strobes of a forbidden word
  gsc::AxiL2 forbidden(9);
  forbidden.config().aw_ready_pct = 100;
  forbidden.config().w_ready_pct = 100;
  forbidden.forbid_write(0x208);
  forbidden.step(gsc::AxiReq{}, 0);
  forbidden.step(aw, 1);
  gsc::AxiReq beat;
  beat.w_valid = true;
  beat.w_strb = 0xf00;
  forbidden.step(beat, 2);
  check(!forbidden.errors().empty(), "L2: store to a forbidden word is reported");

  // A read accepted before a new epoch and still open at it
  gsc::AxiL2 epoch(10);
  epoch.config().ar_ready_pct = 100;
  gsc::AxiReq line_read = read;
  line_read.ar.addr = 0x400;
  line_read.r_ready = true;
  epoch.step(gsc::AxiReq{}, 0);
  epoch.step(line_read, 1);
  epoch.new_epoch(2);
  bool open_reported = !epoch.errors().empty();
  gsc::AxiReq idle;
  idle.r_ready = true;
  for (uint64_t cycle = 3; cycle < 400; cycle++) epoch.step(idle, cycle);
  check(open_reported && epoch.errors().size() >= 2,
        "L2: a read left open at a new epoch and answered after it is reported",
        std::to_string(epoch.errors().size()) + " errors");
}

// A scripted window holds AWREADY low and then write responses back
void check_l2_stall() {
  gsc::AxiL2 l2(11);
  l2.config().aw_ready_pct = 100;
  l2.config().w_ready_pct = 100;
  l2.config().b_valid_pct = 100;
  l2.config().latency = 10;
  l2.config().jitter = 0;
  l2.stall(0, 100, gsc::kL2Aw);
  gsc::AxiReq aw;
  aw.aw.addr = 0x300;
  aw.aw.len = 3;
  aw.aw.size = 5;
  aw.aw.burst = 1;
  aw.aw_valid = true;
  aw.b_ready = true;
  gsc::AxiRsp rsp;
  uint64_t accepted = 0;
  for (uint64_t cycle = 0; cycle < 200 && !accepted; cycle++) {
    if (rsp.aw_ready && cycle > 0) accepted = cycle;
    rsp = l2.step(aw, cycle);
  }
  const gsc::L2Stall& window = l2.stall_window();
  check(accepted >= 100 && window.aw_waited && window.aw_addr == 0x300,
        "L2: AWREADY low through the stall window, waiting address kept",
        "accepted at " + std::to_string(accepted) + ", address " + std::to_string(window.aw_addr));

  gsc::AxiL2 quiet(12);
  quiet.config().aw_ready_pct = 100;
  quiet.config().w_ready_pct = 100;
  quiet.config().b_valid_pct = 100;
  quiet.config().latency = 10;
  quiet.config().jitter = 0;
  quiet.stall(0, 300, gsc::kL2B);
  gsc::AxiReq req;
  req.b_ready = true;
  uint64_t response = 0;
  unsigned beats = 0;
  bool address_taken = false;
  rsp = quiet.step(req, 0);
  for (uint64_t cycle = 1; cycle < 500 && !response; cycle++) {
    if (rsp.b_valid) response = cycle;
    address_taken |= req.aw_valid && rsp.aw_ready;
    beats += req.w_valid && rsp.w_ready;
    req.aw = aw.aw;
    req.aw_valid = !address_taken;
    req.w_valid = beats < 4;
    req.w_strb = 0xffffffffu;
    req.w_last = beats == 3;
    rsp = quiet.step(req, cycle);
  }
  check(response >= 300 && quiet.errors().empty(), "L2: write response held until the stall window ends",
        "response at " + std::to_string(response));
}

// A register file behind APB with random wait states
void check_apb() {
  gsc::ApbDriver driver;
  std::mt19937 rng(9);
  std::map<unsigned, uint32_t> regs;
  std::map<unsigned, uint32_t> expected;
  unsigned reads_ok = 0, errors_seen = 0;
  for (unsigned i = 0; i < 20; i++) {
    uint32_t value = rng();
    driver.write(4 * i, value);
    expected[4 * i] = value;
  }
  for (unsigned i = 0; i < 20; i++)
    driver.read(4 * i, [&, i](const gsc::ApbResult& result) { reads_ok += result.data == expected[4 * i]; });
  driver.read(0xffc, [&](const gsc::ApbResult& result) { errors_seen += result.error; });

  gsc::ApbRsp rsp;
  bool protocol_ok = true;
  gsc::ApbReq previous;
  for (uint64_t cycle = 0; cycle < 2000 && !driver.idle(); cycle++) {
    gsc::ApbReq req = driver.req();
    if (previous.psel && !previous.penable && !(req.psel && req.penable && req.paddr == previous.paddr))
      protocol_ok = false;
    // Slave: answers in the access phase, sometimes after a wait
    gsc::ApbRsp next;
    if (req.psel && req.penable && !rsp.pready) {
      next.pready = rng() % 3 != 0;
      if (next.pready) {
        if (req.paddr >= 0x100) next.pslverr = true;
        else if (req.pwrite) regs[req.paddr] = req.pwdata;
        else next.prdata = regs[req.paddr];
      }
    }
    driver.step(rsp, cycle);
    previous = req;
    rsp = next;
  }
  check(reads_ok == 20, "APB: registers read back", std::to_string(reads_ok) + " of 20");
  check(errors_seen == 1, "APB: PSLVERR passed to the caller");
  check(protocol_ok && driver.errors().empty(), "APB: setup then access phase");
}

// A core stand-in that takes CTAs and reports each after a delay
void check_distributor() {
  gsc::Distributor distributor(4);
  for (uint32_t id = 0; id < 40; id++) {
    gsc::DescBits desc;
    desc.cta_id = id;
    desc.threads = 8;
    distributor.push(desc);
  }
  std::mt19937 rng(2);
  std::deque<std::pair<uint64_t, uint32_t>> pending;
  bool cta_ready = false, done_valid = false;
  gsc::Done done;
  bool stable = true;
  for (uint64_t cycle = 0; cycle < 20000 && !distributor.all_reported(); cycle++) {
    bool launch = distributor.cta_valid();
    uint32_t id = launch ? distributor.desc().cta_id : 0;
    bool taken_done = done_valid && distributor.done_ready();
    distributor.step(cta_ready, done_valid, done, cycle);
    if (launch && cta_ready) pending.push_back({cycle + 20 + rng() % 50, id});
    if (taken_done) done_valid = false;
    if (!done_valid && !pending.empty() && pending.front().first <= cycle) {
      done = gsc::Done{};
      done.cta_id = pending.front().second;
      pending.pop_front();
      done_valid = true;
    }
    stable &= !launch || distributor.cta_valid() || cta_ready;
    cta_ready = rng() % 2;
  }
  check(distributor.all_reported() && distributor.errors().empty() && stable,
        "distributor: 40 CTAs launched and reported once");

  gsc::Distributor twice(5);
  gsc::Done again;
  again.cta_id = 9;
  twice.step(false, false, again, 0);
  twice.step(false, true, again, 1);
  twice.step(false, true, again, 2);
  check(!twice.errors().empty(), "distributor: report for a CTA never launched is caught");
}

}  // namespace

// The testbench's SECDED code: every single flip corrected, every double flip detected
void check_secded() {
  std::mt19937 rng(11);
  bool singles = true, doubles = true, distinct = true;
  std::set<unsigned> syndromes;
  for (unsigned bit = 0; bit < gsc::kSecdedCodeBits; bit++) syndromes.insert(gsc::secded_flip_syndrome(bit));
  distinct = syndromes.size() == gsc::kSecdedCodeBits && !syndromes.count(0);
  for (int word = 0; word < 50; word++) {
    uint32_t data = static_cast<uint32_t>(rng());
    uint64_t code = gsc::secded_encode(data);
    singles &= gsc::secded_decode(code).syndrome == 0;
    for (unsigned first = 0; first < gsc::kSecdedCodeBits; first++) {
      gsc::SecdedResult one = gsc::secded_decode(code ^ (uint64_t{1} << first));
      singles &= one.single && !one.double_bit && one.data == data &&
                 one.syndrome == gsc::secded_flip_syndrome(first);
      for (unsigned second = first + 1; second < gsc::kSecdedCodeBits; second++) {
        gsc::SecdedResult two = gsc::secded_decode(code ^ (uint64_t{1} << first) ^ (uint64_t{1} << second));
        doubles &= !two.single && two.double_bit &&
                   two.syndrome == (gsc::secded_flip_syndrome(first) ^ gsc::secded_flip_syndrome(second));
      }
    }
  }
  check(distinct, "secded: 39 distinct nonzero single-flip syndromes");
  check(singles, "secded: single flips corrected");
  check(doubles, "secded: double flips detected");
}

// Fixed latencies: the first R beat is driven 20 cycles after the AR
// transfer and B 10 cycles after the last W beat, so each transfers a cycle
// later, and the last of them is kept as the last response
void check_l2_latency() {
  gsc::AxiL2 l2(13);
  gsc::L2Config& config = l2.config();
  config.latency = 20;
  config.write_latency = 10;
  config.jitter = 0;
  config.ar_ready_pct = 100;
  config.aw_ready_pct = 100;
  config.w_ready_pct = 100;
  config.r_valid_pct = 100;
  config.b_valid_pct = 100;
  gsc::AxiReq req;
  req.r_ready = true;
  req.b_ready = true;
  req.ar.addr = 0x400;
  req.ar.id = 64;
  req.aw.addr = 0x800;
  for (gsc::AxiAx* ax : {&req.ar, &req.aw}) {
    ax->len = 3;
    ax->size = 5;
    ax->burst = 1;
  }
  req.w_strb = 0xffffffffu;

  gsc::AxiRsp rsp = l2.step(req, 0);
  bool ar_done = false, aw_done = false;
  unsigned beats = 0;
  uint64_t ar_cycle = 0, last_beat = 0, first_r = 0, b_cycle = 0, last_transfer = 0;
  for (uint64_t cycle = 1; cycle < 200; cycle++) {
    req.ar_valid = !ar_done;
    req.aw_valid = !aw_done;
    req.w_valid = beats < 4;
    req.w_last = beats == 3;
    if (req.ar_valid && rsp.ar_ready) {
      ar_done = true;
      ar_cycle = cycle;
    }
    aw_done |= req.aw_valid && rsp.aw_ready;
    if (req.w_valid && rsp.w_ready && ++beats == 4) last_beat = cycle;
    if (rsp.r_valid) {
      if (!first_r) first_r = cycle;
      last_transfer = cycle;
    }
    if (rsp.b_valid) {
      if (!b_cycle) b_cycle = cycle;
      last_transfer = cycle;
    }
    rsp = l2.step(req, cycle);
  }
  check(ar_done && first_r == ar_cycle + 21, "L2: fixed read latency of 20 cycles",
        "AR at " + std::to_string(ar_cycle) + ", first R beat at " + std::to_string(first_r));
  check(last_beat && b_cycle == last_beat + 11, "L2: fixed write latency of 10 cycles",
        "last W beat at " + std::to_string(last_beat) + ", B at " + std::to_string(b_cycle));
  check(last_transfer && l2.stats().last_response == last_transfer, "L2: cycle of the last response kept",
        std::to_string(l2.stats().last_response) + " against " + std::to_string(last_transfer));
}

int main() {
  check_secded();
  check_layouts();
  check_l2();
  check_l2_violations();
  check_l2_stall();
  check_l2_latency();
  check_apb();
  check_distributor();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
