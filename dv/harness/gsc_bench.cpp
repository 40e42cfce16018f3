#include "gsc_bench.h"

#include <svdpi.h>

#include <stdexcept>

extern "C" int gsc_tb_gang_flip(int pair, int slot, int bit_index);
// Weak, because a testbench around a netlist has no RAM model to read
extern "C" __attribute__((weak)) int gsc_tb_ram_dump(int array, int slice, int bank);

namespace gsc {

namespace {
Bench* g_bench = nullptr;
svScope g_tb_scope = nullptr;
std::vector<std::vector<uint32_t>>* g_dump_rows = nullptr;
constexpr unsigned kDumpWords = 10;  // DumpBits of gsc_tb_top
}  // namespace

bool Bench::gang_table_flip(unsigned pair, unsigned slot, unsigned bit) {
  if (!g_tb_scope) return false;
  svSetScope(g_tb_scope);
  return gsc_tb_gang_flip(static_cast<int>(pair), static_cast<int>(slot), static_cast<int>(bit)) != 0;
}

bool Bench::read_ram_rows(RamArray array, unsigned slice, unsigned bank,
                          std::vector<std::vector<uint32_t>>& rows) {
  rows.clear();
  if (!g_tb_scope || !gsc_tb_ram_dump) return false;
  svSetScope(g_tb_scope);
  if (!gsc_tb_ram_dump(static_cast<int>(array), static_cast<int>(slice), static_cast<int>(bank))) return false;
  g_dump_rows = &rows;
  run(1);
  g_dump_rows = nullptr;
  svSetScope(g_tb_scope);
  gsc_tb_ram_dump(-1, 0, 0);
  return !rows.empty();
}

unsigned Bench::syndrome_of(std::initializer_list<unsigned> bits) const {
  unsigned syndrome = 0;
  for (unsigned bit : bits) syndrome ^= secded_flip_syndrome(bit);
  return syndrome;
}

Bench* current_bench() { return g_bench; }

Bench::Bench(uint64_t seed, Driver driver)
    : l2(seed * 3 + 1),
      distributor(seed * 5 + 2),
      monitor(kMaxSlices, [this](uint32_t pc) {
        return static_cast<uint64_t>(l2.read32(pc)) | (static_cast<uint64_t>(l2.read32(pc + 4)) << 32);
      }),
      faults(seed * 7 + 3),
      driver_(std::move(driver)) {
  g_bench = this;
}

Bench::~Bench() {
  if (g_bench == this) g_bench = nullptr;
}

void Bench::error(const std::string& text) {
  if (errors_.size() < 50) errors_.push_back("cycle " + std::to_string(cycle_) + ": " + text);
}

std::vector<std::string> Bench::errors() const {
  std::vector<std::string> all = errors_;
  for (const auto* list : {&l2.errors(), &distributor.errors(), &apb.errors(), &monitor.errors()})
    all.insert(all.end(), list->begin(), list->end());
  return all;
}

void Bench::reset(unsigned cycles, bool prime) {
  driver_.set_reset_n(false);
  for (unsigned i = 0; i < cycles; i++) {
    prime_ = prime && i + 1 == cycles;
    driver_.tick();
    if (every_cycle) every_cycle(cycle_);
  }
  prime_ = false;
  driver_.set_reset_n(true);
}

void Bench::run(unsigned cycles) {
  for (unsigned i = 0; i < cycles; i++) {
    driver_.tick();
    if (every_cycle) every_cycle(cycle_);
  }
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t limit) {
  uint64_t end = cycle_ + limit;
  while (!done()) {
    if (cycle_ >= end) return false;
    run(1);
  }
  return true;
}

ApbResult Bench::apb_read(unsigned addr) {
  ApbResult result{0, false};
  bool finished = false;
  apb.read(addr, [&](const ApbResult& value) {
    result = value;
    finished = true;
  });
  if (!run_until([&] { return finished; }, 2000)) {
    error("APB read of register " + std::to_string(addr) + " never completed");
    apb.reset();
  }
  return result;
}

void Bench::apb_write(unsigned addr, uint32_t data) {
  bool finished = false;
  apb.write(addr, data, [&](const ApbResult&) { finished = true; });
  if (!run_until([&] { return finished; }, 2000)) {
    error("APB write of register " + std::to_string(addr) + " never completed");
    apb.reset();
  }
}

// Reading the low word latches the high word for the next read
uint64_t Bench::read_counter(unsigned addr) {
  uint32_t low = apb_read(addr).data;
  uint32_t high = apb_read(addr + 4).data;
  return (static_cast<uint64_t>(high) << 32) | low;
}

void Bench::on_init(unsigned num_slices, unsigned warps_per_slice, const std::vector<unsigned>& widths) {
  static const unsigned expected[] = {kDescBits,   kDoneBits,  kAxReqBits, kAxRspBits,    kApbReqBits,
                                      kApbRspBits, kIssueBits, kWbBits,    kWarpInitBits, kCtaInfoBits};
  static const char* names[] = {"cta_desc_t", "done_t",  "axi_req_t", "axi_rsp_t",   "apb_req_t",
                                "apb_rsp_t",  "issue_t", "wb_t",      "warp_init_t", "cta_info_t"};
  // Zero widths for every observation point mean a ports-only testbench
  observed_ = widths.size() < 10 || widths[6] || widths[7] || widths[8] || widths[9];
  for (size_t i = 0; i < widths.size() && i < 10; i++)
    if (widths[i] != expected[i] && (observed_ || i < 6))
      throw std::runtime_error(std::string("width of ") + names[i] + " is " + std::to_string(widths[i]) +
                               ", the harness expects " + std::to_string(expected[i]));
  num_slices_ = num_slices;
  warps_per_slice_ = warps_per_slice;
  bool verbose = monitor.verbose;
  monitor = Monitor(num_slices, [this](uint32_t pc) {
    return static_cast<uint64_t>(l2.read32(pc)) | (static_cast<uint64_t>(l2.read32(pc + 4)) << 32);
  });
  monitor.verbose = verbose;
  initialized_ = true;
}

void Bench::on_warp_init(const uint32_t* init, const uint32_t* info) {
  if (in_reset_) return;
  monitor.warp_init(decode_warp_init(init), decode_cta_info(info), cycle_);
}

void Bench::on_issue(unsigned slice, const uint32_t* issue) {
  if (in_reset_) return;
  Issue decoded = decode_issue(issue);
  monitor.issue(slice, decoded, cycle_);
  if (issue_hook) issue_hook(slice, decoded, cycle_);
}

void Bench::on_write(unsigned slice, unsigned bank, const uint32_t* write) {
  if (in_reset_) return;
  RegWrite decoded = decode_reg_write(write);
  monitor.reg_write(slice, bank, decoded, cycle_);
  if (write_hook) write_hook(slice, decoded, cycle_);
}

void Bench::on_step(bool rst_n, bool cta_ready, bool done_valid, const uint32_t* done_bits,
                    const uint32_t* axi_req_bits, const uint32_t* apb_rsp_bits, bool irq, bool* cta_valid,
                    uint32_t* desc_bits, bool* done_ready, uint32_t* axi_rsp_bits, uint32_t* apb_req_bits) {
  cycle_++;
  irq_ = irq;
  if (rst_n && irq && !irq_seen_) irq_rise_ = cycle_;
  if (rst_n && irq) irq_seen_ = true;
  Done done = decode_done(done_bits);
  AxiReq axi_req = decode_axi_req(axi_req_bits);
  ApbRsp apb_rsp = decode_apb_rsp(apb_rsp_bits);
  AxiRsp axi_rsp;
  ports_ = PortSample{rst_n,          cta_ready,        cta_valid_,      done_valid,     axi_req.ar_valid,
                      axi_req.aw_valid, axi_req.w_valid, axi_req.r_ready, axi_req.b_ready};

  if (!rst_n) {
    if (!in_reset_) {
      l2.reset();
      distributor.reset();
      monitor.reset();
      apb.reset();
      in_reset_ = true;
      reset_cycles_ = 0;
    }
    if (reset_cycles_ < kResetSettle) {
      reset_cycles_++;
    } else {
      if (cta_ready) error("cta_ready_o high during reset");
      if (done_valid) error("done_valid_o high during reset");
      if (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid) error("AXI valid driven during reset");
      if (strict_reset_ports && (axi_req.r_ready || axi_req.b_ready)) error("RREADY or BREADY high during reset");
    }
    if (prime_) {
      distributor.step(false, false, done, cycle_);
      apb.step(ApbRsp{}, cycle_);
    }
  } else {
    // The first cycle after reset still belongs to it at the ports, and the
    // launch port stays closed for two cycles behind the synchronizer
    if (in_reset_) release_cycle_ = cycle_;
    if (strict_reset_ports && cycle_ == release_cycle_) {
      if (done_valid) error("done_valid_o high in the first cycle after reset");
      if (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid)
        error("AXI valid driven in the first cycle after reset");
      if (axi_req.r_ready || axi_req.b_ready) error("RREADY or BREADY high in the first cycle after reset");
    }
    if (cycle_ - release_cycle_ < 2 && cta_ready) error("cta_ready_o high in the first two cycles after reset");
    in_reset_ = false;
    monitor.end_cycle(cycle_);
    axi_rsp = l2.step(axi_req, cycle_);
    distributor.step(cta_ready, done_valid, done, cycle_);
    for (const auto& report : distributor.reports())
      if (report.second.cycle == cycle_) monitor.cta_reported(report.first);
    apb.step(apb_rsp, cycle_);
  }

  bool launch = distributor.cta_valid() && (rst_n || prime_);
  *cta_valid = launch;
  cta_valid_ = launch;
  encode_desc(launch ? distributor.desc() : DescBits{}, desc_bits);
  *done_ready = rst_n && distributor.done_ready();
  encode_axi_rsp(axi_rsp, axi_rsp_bits);
  encode_apb_req(rst_n || prime_ ? apb.req() : ApbReq{}, apb_req_bits);
}

}  // namespace gsc

// DPI imports of gsc_tb_top

extern "C" void gsc_tb_init(int num_slices, int warps_per_slice, int desc_bits, int done_bits, int axi_req_bits,
                            int axi_rsp_bits, int apb_req_bits, int apb_rsp_bits, int issue_bits, int wb_bits,
                            int warp_init_bits, int cta_info_bits) {
  gsc::Bench* bench = gsc::current_bench();
  gsc::g_tb_scope = svGetScope();
  if (!bench) return;
  bench->on_init(static_cast<unsigned>(num_slices), static_cast<unsigned>(warps_per_slice),
                 {static_cast<unsigned>(desc_bits), static_cast<unsigned>(done_bits),
                  static_cast<unsigned>(axi_req_bits), static_cast<unsigned>(axi_rsp_bits),
                  static_cast<unsigned>(apb_req_bits), static_cast<unsigned>(apb_rsp_bits),
                  static_cast<unsigned>(issue_bits), static_cast<unsigned>(wb_bits),
                  static_cast<unsigned>(warp_init_bits), static_cast<unsigned>(cta_info_bits)});
}

extern "C" void gsc_tb_warp_init(const svBitVecVal* init, const svBitVecVal* info) {
  if (gsc::Bench* bench = gsc::current_bench()) bench->on_warp_init(init, info);
}

extern "C" void gsc_tb_issue(int slice, const svBitVecVal* issue) {
  if (gsc::Bench* bench = gsc::current_bench()) bench->on_issue(static_cast<unsigned>(slice), issue);
}

extern "C" void gsc_tb_rf_write(int slice, int bank, const svBitVecVal* write) {
  if (gsc::Bench* bench = gsc::current_bench())
    bench->on_write(static_cast<unsigned>(slice), static_cast<unsigned>(bank), write);
}

extern "C" void gsc_tb_ram_row(int row, const svBitVecVal* data) {
  auto* rows = gsc::g_dump_rows;
  if (!rows || row < 0) return;
  if (rows->size() <= static_cast<size_t>(row)) rows->resize(static_cast<size_t>(row) + 1);
  (*rows)[static_cast<size_t>(row)].assign(data, data + gsc::kDumpWords);
}

extern "C" void gsc_tb_step(svBit rst_n, svBit cta_ready, svBit done_valid, const svBitVecVal* done,
                            const svBitVecVal* axi_req, const svBitVecVal* apb_rsp, svBit irq, svBit* cta_valid,
                            svBitVecVal* cta_desc, svBit* done_ready, svBitVecVal* axi_rsp, svBitVecVal* apb_req) {
  gsc::Bench* bench = gsc::current_bench();
  if (!bench) return;
  bool valid = false;
  bool ready = false;
  bench->on_step(rst_n, cta_ready, done_valid, done, axi_req, apb_rsp, irq, &valid, cta_desc, &ready, axi_rsp,
                 apb_req);
  *cta_valid = valid;
  *done_ready = ready;
}
