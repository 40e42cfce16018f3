// Field layouts follow the declaration order in gsc_pkg
#include "gsc_ports.h"

#include <stdexcept>
#include <string>

#include "gsc_bits.h"

namespace gsc {

namespace {

void check_end(unsigned remaining, const char* what) {
  if (remaining != 0) throw std::logic_error(std::string("field layout of ") + what + " does not add up");
}

AxiAx take_ax(BitReader& reader) {
  AxiAx ax;
  ax.id = reader.take(7);
  ax.addr = reader.take(32);
  ax.len = reader.take(8);
  ax.size = reader.take(3);
  ax.burst = reader.take(2);
  ax.lock = reader.take(1);
  ax.cache = reader.take(4);
  ax.prot = reader.take(3);
  ax.qos = reader.take(4);
  return ax;
}

void put_ax(BitWriter& writer, const AxiAx& ax) {
  writer.put(7, ax.id);
  writer.put(32, ax.addr);
  writer.put(8, ax.len);
  writer.put(3, ax.size);
  writer.put(2, ax.burst);
  writer.put(1, ax.lock);
  writer.put(4, ax.cache);
  writer.put(3, ax.prot);
  writer.put(4, ax.qos);
}

ErrRec take_err_rec(BitReader& reader) {
  ErrRec rec;
  rec.cls = reader.take(5);
  rec.warp = reader.take(7);
  rec.cta = reader.take(4);
  rec.lane = reader.take(5);
  rec.syndrome = reader.take(7);
  rec.resp = reader.take(2);
  rec.pc = reader.take(32);
  rec.addr = reader.take(32);
  return rec;
}

}  // namespace

void encode_desc(const DescBits& desc, uint32_t* out) {
  BitWriter writer(out, kDescBits);
  writer.put(1, desc.invalidate);
  writer.put(32, desc.param_addr);
  writer.put(3, desc.gang_size);
  writer.put(17, desc.smem_bytes);
  writer.put(7, desc.regs);
  writer.put(11, desc.threads);
  writer.put(32, desc.cta_id);
  writer.put(32, desc.entry_pc);
  check_end(writer.remaining(), "cta_desc_t");
}

ErrRec decode_err_rec(const uint32_t* in) {
  BitReader reader(in, kErrRecBits);
  ErrRec rec = take_err_rec(reader);
  check_end(reader.remaining(), "err_rec_t");
  return rec;
}

Done decode_done(const uint32_t* in) {
  BitReader reader(in, kDoneBits);
  Done done;
  done.cta_id = reader.take(32);
  done.status = reader.take(3);
  done.first_error = take_err_rec(reader);
  check_end(reader.remaining(), "done_t");
  return done;
}

AxiReq decode_axi_req(const uint32_t* in) {
  BitReader reader(in, kAxReqBits);
  AxiReq req;
  req.aw = take_ax(reader);
  req.aw_valid = reader.take(1);
  reader.take_words(256, req.w_data.data());
  req.w_strb = reader.take(32);
  req.w_last = reader.take(1);
  req.w_valid = reader.take(1);
  req.b_ready = reader.take(1);
  req.ar = take_ax(reader);
  req.ar_valid = reader.take(1);
  req.r_ready = reader.take(1);
  check_end(reader.remaining(), "axi_req_t");
  return req;
}

void encode_axi_req(const AxiReq& req, uint32_t* out) {
  BitWriter writer(out, kAxReqBits);
  put_ax(writer, req.aw);
  writer.put(1, req.aw_valid);
  writer.put_words(256, req.w_data.data());
  writer.put(32, req.w_strb);
  writer.put(1, req.w_last);
  writer.put(1, req.w_valid);
  writer.put(1, req.b_ready);
  put_ax(writer, req.ar);
  writer.put(1, req.ar_valid);
  writer.put(1, req.r_ready);
  check_end(writer.remaining(), "axi_req_t");
}

void encode_axi_rsp(const AxiRsp& rsp, uint32_t* out) {
  BitWriter writer(out, kAxRspBits);
  writer.put(1, rsp.aw_ready);
  writer.put(1, rsp.w_ready);
  writer.put(1, rsp.b_valid);
  writer.put(7, rsp.b_id);
  writer.put(2, rsp.b_resp);
  writer.put(1, rsp.ar_ready);
  writer.put(1, rsp.r_valid);
  writer.put(7, rsp.r_id);
  writer.put_words(256, rsp.r_data.data());
  writer.put(2, rsp.r_resp);
  writer.put(1, rsp.r_last);
  check_end(writer.remaining(), "axi_rsp_t");
}

AxiRsp decode_axi_rsp(const uint32_t* in) {
  BitReader reader(in, kAxRspBits);
  AxiRsp rsp;
  rsp.aw_ready = reader.take(1);
  rsp.w_ready = reader.take(1);
  rsp.b_valid = reader.take(1);
  rsp.b_id = reader.take(7);
  rsp.b_resp = reader.take(2);
  rsp.ar_ready = reader.take(1);
  rsp.r_valid = reader.take(1);
  rsp.r_id = reader.take(7);
  reader.take_words(256, rsp.r_data.data());
  rsp.r_resp = reader.take(2);
  rsp.r_last = reader.take(1);
  check_end(reader.remaining(), "axi_rsp_t");
  return rsp;
}

void encode_apb_req(const ApbReq& req, uint32_t* out) {
  BitWriter writer(out, kApbReqBits);
  writer.put(12, req.paddr);
  writer.put(1, req.psel);
  writer.put(1, req.penable);
  writer.put(1, req.pwrite);
  writer.put(32, req.pwdata);
  check_end(writer.remaining(), "apb_req_t");
}

ApbRsp decode_apb_rsp(const uint32_t* in) {
  BitReader reader(in, kApbRspBits);
  ApbRsp rsp;
  rsp.prdata = reader.take(32);
  rsp.pready = reader.take(1);
  rsp.pslverr = reader.take(1);
  check_end(reader.remaining(), "apb_rsp_t");
  return rsp;
}

Issue decode_issue(const uint32_t* in) {
  BitReader reader(in, kIssueBits);
  Issue issue;
  issue.valid = reader.take(1);
  issue.slot = reader.take(5);
  issue.split = reader.take(3);
  issue.pc = reader.take(32);
  issue.mask = reader.take(8);
  issue.op = reader.take(7);
  issue.pipe = reader.take(3);
  issue.rd = reader.take(6);
  issue.ra = reader.take(6);
  issue.rb = reader.take(6);
  issue.rc = reader.take(6);
  issue.wr_rd = reader.take(1);
  reader.skip(3);  // use_ra, use_rb, use_rc
  issue.imm_b = reader.take(1);
  issue.imm = reader.take(32);
  issue.invalid = reader.take(1);
  issue.lsplit = reader.take(1);
  issue.group = reader.take(4);
  check_end(reader.remaining(), "issue_t");
  return issue;
}

RegWrite decode_reg_write(const uint32_t* in) {
  BitReader reader(in, kWbBits);
  RegWrite write;
  write.valid = reader.take(1);
  write.slot = reader.take(5);
  write.cta = reader.take(4);
  write.rd = reader.take(6);
  write.mask = reader.take(8);
  // lanes_t is [Lanes-1:0][31:0], so lane 0 sits in the low word
  uint32_t data[kLanes];
  reader.take_words(256, data);
  for (unsigned lane = 0; lane < kLanes; lane++) write.data[lane] = data[lane];
  write.sb_clear = reader.take(1);
  check_end(reader.remaining(), "wb_t");
  return write;
}

WarpInit decode_warp_init(const uint32_t* in) {
  BitReader reader(in, kWarpInitBits);
  WarpInit init;
  init.valid = reader.take(1);
  init.warp = reader.take(7);
  init.cta = reader.take(4);
  init.pc = reader.take(32);
  init.live = reader.take(8);
  init.row_base = reader.take(8);
  init.row_count = reader.take(5);
  init.tid_base = reader.take(10);
  init.gang = reader.take(2);
  init.members = reader.take(4);
  init.policy = reader.take(3);
  check_end(reader.remaining(), "warp_init_t");
  return init;
}

CtaInfo decode_cta_info(const uint32_t* in) {
  BitReader reader(in, kCtaInfoBits);
  CtaInfo info;
  info.valid = reader.take(1);
  info.cta_id = reader.take(32);
  info.threads = reader.take(11);
  info.param_addr = reader.take(32);
  info.smem_base = reader.take(7);
  info.smem_bytes = reader.take(17);
  info.policy = reader.take(3);
  check_end(reader.remaining(), "cta_info_t");
  return info;
}

}  // namespace gsc
