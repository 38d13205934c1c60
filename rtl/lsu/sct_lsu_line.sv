// Store line image and line request stage of the LSU, holding the request offered to the L1D.
module sct_lsu_line
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;
  import sct_lsu_pkg::*;
#(
    parameter  int unsigned LIT_ENTRIES = 64,
    parameter  int unsigned ASLOTS      = 4,
    localparam int unsigned LIT_W       = $clog2(LIT_ENTRIES),
    localparam int unsigned ASLOT_W     = $clog2(ASLOTS)
) (
    input logic clk_i,
    input logic rst_ni,
    input gen_t gen_i [NUM_WARPS],

    // CHECK STAGE
    input logic                     check_valid_i,
    input op_class_e                check_class_i,
    input lsu_inst_t                check_inst_i,
    input mem_size_e                check_size_i,
    input warp_data_t               check_addr_i,
    input warp_data_t               check_data_i,
    input logic       [  LIT_W-1:0] check_lit_i,
    input logic       [ASLOT_W-1:0] check_slot_i,
    input lane_mask_t               trap_lanes_i,
    input cause_e                   trap_cause_i,
    input lane_mask_t               check_rem_i,    // lanes still to move

    // STAGE LOAD
    input  logic       load_i,
    input  q_kind_e    load_kind_i,
    input  wait_res_e  load_res_i,    // the reason of a refusal before anything is recorded
    input  logic       load_final_i,  // no lanes remain behind this move
    input  lane_mask_t load_lanes_i,
    input  dmem_tag_t  tag_i,         // free line tag for a load
    output lane_mask_t line_lanes_o,  // remaining lanes on the lead lane's line

    // STAGED REQUEST
    input  logic                     order_ok_i,      // the warp's oldest unaccepted instruction
    output logic                     free_o,
    output q_kind_e                  kind_o,
    output logic                     final_o,
    output lsu_inst_t                inst_o,
    output dmem_kind_e               dkind_o,
    output lane_mask_t               lanes_o,
    output dmem_tag_t                tag_o,
    output logic       [        4:0] lane_o,
    output logic       [  LIT_W-1:0] lit_o,
    output logic       [ASLOT_W-1:0] slot_o,
    output logic                     line_req_o,
    output logic                     line_go_o,
    output logic                     refuse_o,
    output wait_res_e                refuse_res_o,
    output logic                     local_refuse_o,  // refused before anything is recorded
    output wait_res_e                local_res_o,
    output logic                     take_o,          // the L1D accepts the line
    output logic                     accept_final_o,  // the instruction's last lanes are accepted

    // LOCAL RETIREMENT
    input  warp_id_t                   drop_warp_i,    // dropped local step
    input  reg_t                       drop_rd_i,
    input  logic                       drop_we_i,
    input  retire_class_e              drop_class_i,
    output logic                       retire_req_o,
    output logic          [PART_W-1:0] retire_part_o,
    output lsu_wb_t                    retire_wb_o,
    output lsu_trap_t                  retire_trap_o,
    input  logic                       local_gnt_i,

    sct_dmem_if.lsu dmem
);

  // LEAD LANE AND ITS LINE
  logic       [4:0] lead;
  line_addr_t       lead_line;
  lane_mask_t       line_lanes;

  always_comb begin
    lead = '0;
    for (int l = WARP_SIZE - 1; l >= 0; l--) begin
      if (check_rem_i[l]) lead = 5'(l);
    end
    lead_line = check_addr_i[lead][31:LINE_OFF_W];
    for (int l = 0; l < WARP_SIZE; l++) begin
      line_lanes[l] = check_rem_i[l] && (check_addr_i[l][31:LINE_OFF_W] == lead_line);
    end
    if (check_class_i == OP_GATOM) line_lanes = lane_mask_t'(1) << lead;
  end

  // STORE LINE IMAGE
  logic [ LINE_BITS-1:0] store_data;
  logic [LINE_BYTES-1:0] store_strb;

  always_comb begin
    store_data = '0;
    store_strb = '0;
    for (int l = 0; l < WARP_SIZE; l++) begin
      logic  [3:0] lane_strb;
      word_t       lane_word;
      logic  [4:0] word_idx;

      case (check_size_i)
        SIZE_BYTE: begin
          lane_strb = 4'b0001 << check_addr_i[l][1:0];
          lane_word = {4{check_data_i[l][7:0]}};
        end
        SIZE_HALF: begin
          lane_strb = 4'b0011 << check_addr_i[l][1:0];
          lane_word = {2{check_data_i[l][15:0]}};
        end
        default: begin
          lane_strb = 4'b1111;
          lane_word = check_data_i[l];
        end
      endcase
      word_idx = check_addr_i[l][LINE_OFF_W-1:2];
      // Later lanes overwrite earlier ones, so the highest lane wins a shared byte.
      for (int k = 0; k < WORDS; k++) begin
        for (int j = 0; j < 4; j++) begin
          if (line_lanes[l] && (word_idx == 5'(k)) && lane_strb[j]) begin
            store_data[(k*4+j)*8+:8] = lane_word[j*8+:8];
            store_strb[k*4+j]        = 1'b1;
          end
        end
      end
    end
  end

  // LINE REQUEST STAGE
  logic                        q_valid_q;
  logic                        q_valid_d;
  q_kind_e                     q_kind_q;
  wait_res_e                   q_res_q;
  logic                        q_final_q;
  dmem_kind_e                  q_dkind_q;
  lsu_inst_t                   q_inst_q;
  line_addr_t                  q_line_q;
  lane_mask_t                  q_lanes_q;
  dmem_tag_t                   q_tag_q;
  logic       [ LINE_BITS-1:0] q_wdata_q [2];
  logic       [LINE_BYTES-1:0] q_wstrb_q [2];
  logic                        q_wsel_q;  // store data buffer of the staged request
  logic       [           4:0] q_word_q;
  logic       [           4:0] q_lane_q;
  word_t                       q_adata_q;
  logic       [     LIT_W-1:0] q_lit_q;
  logic       [   ASLOT_W-1:0] q_slot_q;
  cause_e                      q_cause_q;
  logic                        q_retire_req;
  logic                        q_retire_gnt;
  logic                        q_adv;
  logic                        q_acc;
  logic                        q_ref;
  logic                        q_line_req;
  logic                        q_line_go;
  logic                        q_local_ref;

  // REQUEST OUTCOME
  assign q_line_req = q_valid_q && (q_kind_q == Q_LINE);
  assign q_line_go = q_line_req && order_ok_i;
  assign q_local_ref = q_valid_q && (q_kind_q == Q_REFUSE);
  assign q_adv = q_valid_q && ((q_kind_q == Q_LINE) ? (!order_ok_i || dmem.req_ready) :
      (q_kind_q != Q_RETIRE));
  assign q_ref = q_local_ref || (q_line_req && !order_ok_i) ||
      (q_line_go && dmem.req_ready && dmem.req_refuse);
  assign q_acc = q_adv && !q_ref;
  assign q_valid_d = load_i || (q_valid_q && !q_adv);
  assign q_retire_req = q_valid_q && (q_kind_q == Q_RETIRE);
  assign q_retire_gnt = q_retire_req && local_gnt_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      q_valid_q <= 1'b0;
      q_kind_q  <= Q_LINE;
      q_res_q   <= WAIT_BEHIND;
      q_final_q <= 1'b0;
    end else begin
      q_valid_q <= q_valid_d;
      if (load_i) begin
        q_kind_q  <= load_kind_i;
        q_res_q   <= load_res_i;
        q_final_q <= load_final_i;
      end else if (q_retire_gnt) begin
        // A retirement is accepted in the cycle after its final writeback is granted, so the
        // acceptance and the staging register's loads do not wait on the writeback arbitration.
        q_kind_q <= Q_ACCEPT;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      case (check_class_i)
        OP_GLOAD:  q_dkind_q <= DMEM_LOAD;
        OP_GSTORE: q_dkind_q <= DMEM_STORE;
        default:   q_dkind_q <= DMEM_ATOMIC;
      endcase
      q_inst_q <= check_inst_i;
      q_line_q <= lead_line;
      // A retirement carries the failed lanes, a refused local step every lane.
      q_lanes_q <= (load_kind_i == Q_RETIRE) ? trap_lanes_i :
          (load_kind_i == Q_REFUSE) ? check_inst_i.mask : load_lanes_i;
      q_cause_q <= trap_cause_i;
      q_tag_q <= (check_class_i == OP_GATOM) ? dmem_tag_t'(check_slot_i) : tag_i;
      q_word_q <= check_addr_i[lead][LINE_OFF_W-1:2];
      q_lane_q <= lead;
      q_adata_q <= (check_inst_i.mem.kind == MEM_LR) ? '0 : check_data_i[lead];
      q_lit_q <= check_lit_i;
      q_slot_q <= check_slot_i;
    end
  end

  // STORE DATA BUFFERS
  // The line image is written to the buffer that the staged request does not use, in every
  // cycle in which the check stage holds a store, and the staging register takes that buffer
  // when it loads the store. The wide write then does not wait for the L1D's decision.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) q_wsel_q <= 1'b0;
    else if (load_i && (check_class_i == OP_GSTORE)) q_wsel_q <= !q_wsel_q;
  end

  always_ff @(posedge clk_i) begin
    if (check_valid_i && (check_class_i == OP_GSTORE)) begin
      q_wdata_q[!q_wsel_q] <= store_data;
      q_wstrb_q[!q_wsel_q] <= store_strb;
    end
  end

  assign dmem.req_valid = q_line_go;
  assign dmem.req_kind = q_dkind_q;
  assign dmem.req_warp = q_inst_q.warp;
  assign dmem.req_line = q_line_q;
  assign dmem.req_lanes = q_lanes_q;
  assign dmem.req_tag = q_tag_q;
  assign dmem.req_last = q_final_q;
  assign dmem.req_gen = gen_i[q_inst_q.warp];
  assign dmem.req_pc = q_inst_q.pc;
  assign dmem.req_wdata = q_wdata_q[q_wsel_q];
  assign dmem.req_wstrb = q_wstrb_q[q_wsel_q];
  assign dmem.req_word = q_word_q;
  assign dmem.req_lane = q_lane_q;
  assign dmem.req_adata = q_adata_q;

  always_comb begin
    case (q_inst_q.mem.kind)
      MEM_LR:  dmem.req_amo = AMO_LR;
      MEM_SC:  dmem.req_amo = AMO_SC;
      default: dmem.req_amo = q_inst_q.mem.amo;
    endcase
  end

  // LOCAL RETIREMENT
  // The writeback of an instruction whose lanes all trapped, or of a dropped local step.
  lsu_wb_t                retire_wb;
  lsu_trap_t              retire_trap;
  logic      [PART_W-1:0] retire_part;

  always_comb begin
    retire_wb      = '0;
    retire_wb.last = 1'b1;
    retire_trap    = '0;
    if (q_retire_req) begin
      retire_part       = q_inst_q.part;
      retire_wb.warp    = q_inst_q.lwarp;
      retire_wb.rd      = q_inst_q.rd;
      retire_wb.rd_we   = q_inst_q.rd_we && (mem_class(q_inst_q.mem.kind) != RETIRE_STORE);
      retire_wb.rclass  = mem_class(q_inst_q.mem.kind);
      retire_trap.warp  = q_inst_q.warp;
      retire_trap.mask  = q_lanes_q;
      retire_trap.pc    = q_inst_q.pc;
      retire_trap.cause = q_cause_q;
    end else begin
      retire_part      = part_of(drop_warp_i);
      retire_wb.warp   = local_of(drop_warp_i);
      retire_wb.rd     = drop_rd_i;
      retire_wb.rd_we  = drop_we_i;
      retire_wb.rclass = drop_class_i;
    end
  end

  // OUTPUTS
  assign free_o         = !q_valid_q || q_acc;
  assign kind_o         = q_kind_q;
  assign final_o        = q_final_q;
  assign inst_o         = q_inst_q;
  assign dkind_o        = q_dkind_q;
  assign lanes_o        = q_lanes_q;
  assign tag_o          = q_tag_q;
  assign lane_o         = q_lane_q;
  assign lit_o          = q_lit_q;
  assign slot_o         = q_slot_q;
  assign line_req_o     = q_line_req;
  assign line_go_o      = q_line_go;
  assign refuse_o       = q_ref;
  assign refuse_res_o   = q_local_ref ? q_res_q : order_ok_i ? dmem.req_res : WAIT_BEHIND;
  assign local_refuse_o = q_local_ref;
  assign local_res_o    = q_res_q;
  assign take_o         = q_line_go && dmem.req_ready && !dmem.req_refuse;
  assign accept_final_o = q_acc && q_final_q;
  assign retire_req_o   = q_retire_req;
  assign retire_part_o  = retire_part;
  assign retire_wb_o    = retire_wb;
  assign retire_trap_o  = retire_trap;
  assign line_lanes_o   = line_lanes;

endmodule
