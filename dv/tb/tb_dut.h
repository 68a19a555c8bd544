// Port-level view of the design under test

#ifndef TB_DUT_H
#define TB_DUT_H

#include <cstdint>
#include <memory>
#include <string>

#include "ol_model.h"

namespace tb {

// Addresses on these structs are pc[38:1], as on the ports
struct DecodeLane {
  uint32_t insn = 0;
  uint64_t pc = 0;
  uint8_t id = 0;
  uint8_t off = 0;
  bool rvc = false;
  bool last = false;
  bool pred_taken = false;
  uint64_t pred_target = 0;
  bool fault = false;
};

struct DutInputs {
  bool rst_n = false;
  uint64_t reset_pc = 0;
  bool redir_valid = false;
  ol::Redirect redir;
  bool resolve_valid[2] = {false, false};
  ol::Resolve resolve[2];
  bool commit_valid[4] = {false, false, false, false};
  ol::Commit commit[4];
  bool fetch_req_ready = false;
  bool fetch_rsp_valid = false;
  uint16_t parcels[16] = {};
  bool fetch_err = false;
  uint8_t fetch_err_parcel = 0;
  bool prefetch_ready = false;
  bool dec_ready = false;
  bool csr_req_valid = false;
  ol::CsrReq csr_req;
  bool csr_rsp_ready = false;
};

struct DutOutputs {
  bool redir_ready = false;
  bool resolve_ready = false;
  bool commit_ready = false;
  bool fetch_req_valid = false;
  uint64_t fetch_req_pc = 0;
  uint8_t fetch_req_id = 0;
  bool fetch_kill = false;
  bool fetch_rsp_ready = false;
  bool prefetch_valid = false;
  uint64_t prefetch_pc = 0;
  bool dec_valid[4] = {false, false, false, false};
  DecodeLane dec[4];
  bool csr_req_ready = false;
  bool csr_rsp_valid = false;
  uint64_t csr_rdata = 0;
  bool csr_err = false;
  ol::Trace trace;
};

class Dut {
 public:
  virtual ~Dut() = default;
  // Apply the inputs of this cycle and return the outputs they produce
  virtual const DutOutputs& evaluate(const DutInputs& inputs) = 0;
  // Advance one clock with the inputs last evaluated
  virtual void tick() = 0;
  virtual void finish() {}
  // True once an assertion in the design failed
  virtual bool assertion_failed() const { return false; }
};

std::unique_ptr<Dut> make_rtl_dut(int argc, char** argv, uint64_t seed);

}  // namespace tb

#endif  // TB_DUT_H
