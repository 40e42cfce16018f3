// C++ views of the gsc_pkg port and observation structs
#pragma once

#include <array>
#include <cstdint>

namespace gsc {

using Line = std::array<uint32_t, 8>;  // one 256-bit beat

constexpr unsigned kLanes = 8;
constexpr unsigned kMaxSlices = 4;
constexpr unsigned kMaxSlots = 32;
constexpr unsigned kBanks = 4;
constexpr unsigned kMaxCtas = 16;

// Packed widths, checked against $bits() from the testbench at start
constexpr unsigned kDescBits = 135;
constexpr unsigned kErrRecBits = 94;
constexpr unsigned kDoneBits = 129;
constexpr unsigned kAxReqBits = 422;
constexpr unsigned kAxRspBits = 280;
constexpr unsigned kApbReqBits = 47;
constexpr unsigned kApbRspBits = 34;
constexpr unsigned kIssueBits = 126;
constexpr unsigned kWbBits = 281;
constexpr unsigned kWarpInitBits = 84;
constexpr unsigned kCtaInfoBits = 103;

struct DescBits {
  bool invalidate = false;
  uint32_t param_addr = 0, gang_size = 1, smem_bytes = 0, regs = 0, threads = 0, cta_id = 0, entry_pc = 0;
};

struct ErrRec {
  unsigned cls = 0, warp = 0, cta = 0, lane = 0, syndrome = 0, resp = 0;
  uint32_t pc = 0, addr = 0;
};

struct Done {
  uint32_t cta_id = 0;
  unsigned status = 0;
  ErrRec first_error;
};

struct AxiAx {
  unsigned id = 0;
  uint32_t addr = 0;
  unsigned len = 0, size = 0, burst = 0, lock = 0, cache = 0, prot = 0, qos = 0;
  bool operator==(const AxiAx& o) const {
    return id == o.id && addr == o.addr && len == o.len && size == o.size && burst == o.burst && lock == o.lock &&
           cache == o.cache && prot == o.prot && qos == o.qos;
  }
};

struct AxiReq {
  AxiAx aw;
  bool aw_valid = false;
  Line w_data{};
  uint32_t w_strb = 0;
  bool w_last = false, w_valid = false, b_ready = false;
  AxiAx ar;
  bool ar_valid = false, r_ready = false;
};

struct AxiRsp {
  bool aw_ready = false, w_ready = false, b_valid = false;
  unsigned b_id = 0, b_resp = 0;
  bool ar_ready = false, r_valid = false;
  unsigned r_id = 0;
  Line r_data{};
  unsigned r_resp = 0;
  bool r_last = false;
};

struct ApbReq {
  unsigned paddr = 0;
  bool psel = false, penable = false, pwrite = false;
  uint32_t pwdata = 0;
};

struct ApbRsp {
  uint32_t prdata = 0;
  bool pready = false, pslverr = false;
};

struct Issue {
  bool valid = false;
  unsigned slot = 0, split = 0;
  uint32_t pc = 0;
  unsigned mask = 0;
  unsigned op = 0, pipe = 0, rd = 0, ra = 0, rb = 0, rc = 0;
  bool wr_rd = false, imm_b = false, invalid = false;
  bool lsplit = false;  // split-check load
  uint32_t imm = 0;
  unsigned group = 0;
};

struct RegWrite {
  bool valid = false;
  unsigned slot = 0, cta = 0, rd = 0, mask = 0;
  std::array<uint32_t, kLanes> data{};
  bool sb_clear = false;
};

struct WarpInit {
  bool valid = false;
  unsigned warp = 0, cta = 0;
  uint32_t pc = 0;
  unsigned live = 0, row_base = 0, row_count = 0, tid_base = 0, gang = 0, members = 0, policy = 0;
};

struct CtaInfo {
  bool valid = false;
  uint32_t cta_id = 0, threads = 0, param_addr = 0;
  unsigned smem_base = 0, smem_bytes = 0, policy = 0;
};

void encode_desc(const DescBits& desc, uint32_t* out);
Done decode_done(const uint32_t* in);
ErrRec decode_err_rec(const uint32_t* in);
AxiReq decode_axi_req(const uint32_t* in);
void encode_axi_rsp(const AxiRsp& rsp, uint32_t* out);
void encode_apb_req(const ApbReq& req, uint32_t* out);
ApbRsp decode_apb_rsp(const uint32_t* in);
Issue decode_issue(const uint32_t* in);
RegWrite decode_reg_write(const uint32_t* in);
WarpInit decode_warp_init(const uint32_t* in);
CtaInfo decode_cta_info(const uint32_t* in);

// Inverse codecs, for the self-test of the field layouts
AxiRsp decode_axi_rsp(const uint32_t* in);
void encode_axi_req(const AxiReq& req, uint32_t* out);

}  // namespace gsc
