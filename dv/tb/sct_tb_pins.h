#pragma once

#include <cstdint>

namespace sct {

// AXI4 signals of the core's master port, as plain values.
struct AxiPins {
  // core outputs
  bool aw_valid = false;
  uint32_t aw_id = 0;
  uint32_t aw_addr = 0;
  uint32_t aw_len = 0;
  uint32_t aw_size = 0;
  uint32_t aw_burst = 0;
  bool w_valid = false;
  uint8_t w_data[32] = {};
  uint32_t w_strb = 0;
  bool w_last = false;
  bool b_ready = false;
  bool ar_valid = false;
  uint32_t ar_id = 0;
  uint32_t ar_addr = 0;
  uint32_t ar_len = 0;
  uint32_t ar_size = 0;
  uint32_t ar_burst = 0;
  bool r_ready = false;
  // core inputs
  bool aw_ready = false;
  bool w_ready = false;
  bool b_valid = false;
  uint32_t b_id = 0;
  uint32_t b_resp = 0;
  bool ar_ready = false;
  bool r_valid = false;
  uint32_t r_id = 0;
  uint8_t r_data[32] = {};
  uint32_t r_resp = 0;
  bool r_last = false;
};

struct AtomPins {
  bool req_valid = false;
  uint32_t req_op = 0;
  uint32_t req_addr = 0;
  uint32_t req_data = 0;
  uint32_t req_id = 0;
  bool rsp_ready = false;
  bool req_ready = false;
  bool rsp_valid = false;
  uint32_t rsp_data = 0;
  bool rsp_err = false;
};

}  // namespace sct
