// Line requests from the LSU to the L1D and their completions.
interface sct_dmem_if;

  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;

  // REQUEST
  // The L1D answers in the cycle it raises req_ready: accepted, or refused when req_refuse is set.
  logic                        req_valid;
  logic                        req_ready;
  logic                        req_refuse;
  wait_res_e                   req_res;
  dmem_kind_e                  req_kind;
  warp_id_t                    req_warp;
  line_addr_t                  req_line;
  lane_mask_t                  req_lanes;
  dmem_tag_t                   req_tag;
  logic                        req_last;  // store: final burst of the instruction
  gen_t                        req_gen;  // returned with store completions
  word_t                       req_pc;
  logic       [ LINE_BITS-1:0] req_wdata;  // store: line image
  logic       [LINE_BYTES-1:0] req_wstrb;
  amo_op_e                     req_amo;
  logic       [           4:0] req_word;  // atomic: word within the line
  logic       [           4:0] req_lane;
  word_t                       req_adata;
  logic                        req_held;  // the request may take the allocation held for it
  logic                        req_alloc;  // the accepted load miss took an MSHR or queue slot
  logic       [   HELD_W-1:0]  held_count;  // allocations held for woken replays
  logic                        req_wt_held;  // the store may take the tracker entry held for it
  logic       [   HELD_W-1:0]  wt_held_count;  // tracker entries held for woken stores
  logic                        req_port_held;  // the atomic lane may take the queue entry held for it
  logic       [   HELD_W-1:0]  port_held_count;  // atomic queue entries held for woken atomics
  logic       [NUM_WARPS-1:0]  order_drop;  // the warp's line hold ends: drop or launch

  // LOAD DATA
  logic                        ld_valid;
  logic                        ld_ready;
  dmem_tag_t                   ld_tag;
  logic       [ LINE_BITS-1:0] ld_data;
  logic       [     BEATS-1:0] ld_err;  // beats answered with SLVERR or DECERR

  // STORE COMPLETION, one per burst in order
  logic                        st_valid;
  logic                        st_ready;
  warp_id_t                    st_warp;
  lane_mask_t                  st_lanes;
  logic                        st_err;
  logic                        st_last;
  gen_t                        st_gen;
  word_t                       st_pc;

  // ATOMIC COMPLETION, one per lane in request order
  logic                        at_valid;
  dmem_tag_t                   at_tag;
  logic       [           4:0] at_lane;
  word_t                       at_data;
  logic                        at_err;

  // FENCE
  logic                        fence_valid;
  logic                        fence_ready;
  logic                        fence_done;

  // WAKE-UPS, entries freed at the previous clock edge
  logic       [    WAKE_W-1:0] wake_count                                         [NUM_WAIT_RES];

  modport lsu(
      output req_valid, req_kind, req_warp, req_line, req_lanes, req_tag, req_last, req_gen,
             req_pc, req_wdata, req_wstrb, req_amo, req_word, req_lane, req_adata, req_held,
             held_count, req_wt_held, wt_held_count, req_port_held, port_held_count, order_drop,
             ld_ready, st_ready, fence_valid,
      input req_ready, req_refuse, req_res, req_alloc, ld_valid, ld_tag, ld_data, ld_err, st_valid,
             st_warp, st_lanes, st_err, st_last, st_gen, st_pc, at_valid, at_tag, at_lane, at_data,
             at_err, fence_ready, fence_done, wake_count
  );
  modport l1d(
      input req_valid, req_kind, req_warp, req_line, req_lanes, req_tag, req_last, req_gen,
             req_pc, req_wdata, req_wstrb, req_amo, req_word, req_lane, req_adata, req_held,
             held_count, req_wt_held, wt_held_count, req_port_held, port_held_count, order_drop,
             ld_ready, st_ready, fence_valid,
      output req_ready, req_refuse, req_res, req_alloc, ld_valid, ld_tag, ld_data, ld_err, st_valid,
             st_warp, st_lanes, st_err, st_last, st_gen, st_pc, at_valid, at_tag, at_lane, at_data,
             at_err, fence_ready, fence_done, wake_count
  );

endinterface
