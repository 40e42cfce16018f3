// Testbench state behind the DPI calls of gsc_tb_top
#pragma once

#include <cstdint>
#include <functional>
#include <initializer_list>
#include <string>
#include <vector>

#include "gsc_apb.h"
#include "gsc_axi_l2.h"
#include "gsc_distributor.h"
#include "gsc_fault.h"
#include "gsc_monitor.h"
#include "gsc_ports.h"
#include "gsc_secded.h"

namespace gsc {

// Port values as they stood before the last clock edge
struct PortSample {
  bool rst_n = false, cta_ready = false, cta_valid = false, done_valid = false;
  bool ar_valid = false, aw_valid = false, w_valid = false, r_ready = false, b_ready = false;
};

class Bench {
 public:
  struct Driver {
    std::function<void()> tick;             // one clock cycle, edge then low phase
    std::function<void(bool)> set_reset_n;  // applied in the low phase
  };

  Bench(uint64_t seed, Driver driver);
  ~Bench();

  AxiL2 l2;
  Distributor distributor;
  ApbDriver apb;
  Monitor monitor;
  FaultInjector faults;

  uint64_t cycle() const { return cycle_; }
  unsigned num_slices() const { return num_slices_; }
  unsigned warps_per_slice() const { return warps_per_slice_; }
  bool initialized() const { return initialized_; }
  // False for a testbench that sees the ports alone, such as one around a netlist
  bool observed() const { return observed_; }
  bool irq() const { return irq_; }
  bool irq_seen() const { return irq_seen_; }
  uint64_t irq_rise() const { return irq_rise_; }  // first cycle irq_o was seen high
  void clear_irq_seen() {
    irq_seen_ = false;
    irq_rise_ = 0;
  }
  uint64_t release_cycle() const { return release_cycle_; }  // first cycle after rst_ni rose

  // Also checks RREADY and BREADY in reset and every port in the first cycle after it
  bool strict_reset_ports = false;

  // rst_ni low for the given cycles. With prime set, the distributor and the
  // APB driver already present their next transfer at the last reset edge,
  // so both are offered in the first cycle after reset.
  void reset(unsigned cycles, bool prime = false);
  void run(unsigned cycles);
  bool run_until(const std::function<bool()>& done, uint64_t limit);

  // Flips one bit of the gang table entry of a slice pair and warp slot;
  // false when the testbench was built without the hook
  bool gang_table_flip(unsigned pair, unsigned slot, unsigned bit);

  // Every row of one register-file bank (slice and bank) or shared-memory
  // bank (bank alone), read from its RAM model at the next clock edge. A
  // row comes as 32-bit words, bit 0 of the row in bit 0 of word 0. False
  // when the testbench has no read-back of that array.
  enum class RamArray { RegFile = 0, Shared = 1 };
  bool read_ram_rows(RamArray array, unsigned slice, unsigned bank, std::vector<std::vector<uint32_t>>& rows);

  // SECDED syndrome of the flipped bits of one codeword ({check, data}, data
  // in bits 31:0), from the testbench's own code
  unsigned syndrome_of(std::initializer_list<unsigned> bits) const;

  ApbResult apb_read(unsigned addr);
  void apb_write(unsigned addr, uint32_t data);
  uint64_t read_counter(unsigned addr);

  std::function<void(uint64_t)> every_cycle;  // runs between cycles, outside eval
  std::function<void(unsigned, const Issue&, uint64_t)> issue_hook;
  std::function<void(unsigned, const RegWrite&, uint64_t)> write_hook;
  const PortSample& ports() const { return ports_; }
  std::vector<std::string> errors() const;
  void error(const std::string& text);

  // DPI entry points
  void on_init(unsigned num_slices, unsigned warps_per_slice, const std::vector<unsigned>& widths);
  void on_warp_init(const uint32_t* init, const uint32_t* info);
  void on_issue(unsigned slice, const uint32_t* issue);
  void on_write(unsigned slice, unsigned bank, const uint32_t* write);
  void on_step(bool rst_n, bool cta_ready, bool done_valid, const uint32_t* done, const uint32_t* axi_req,
               const uint32_t* apb_rsp, bool irq, bool* cta_valid, uint32_t* desc, bool* done_ready,
               uint32_t* axi_rsp, uint32_t* apb_req);

 private:
  Driver driver_;
  uint64_t cycle_ = 0;
  unsigned num_slices_ = 0;
  unsigned warps_per_slice_ = 0;
  bool initialized_ = false;
  bool observed_ = true;

  // Reset cycles before the ports are checked
  static constexpr unsigned kResetSettle = 2;
  bool in_reset_ = false;
  unsigned reset_cycles_ = 0;
  bool prime_ = false;
  bool irq_ = false;
  bool irq_seen_ = false;
  uint64_t irq_rise_ = 0;
  uint64_t release_cycle_ = 0;
  bool apb_timeout_ = false;
  std::vector<std::string> errors_;
  PortSample ports_;
  bool cta_valid_ = false;
};

Bench* current_bench();

}  // namespace gsc
