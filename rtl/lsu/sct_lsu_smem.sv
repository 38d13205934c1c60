// Shared memory of the LSU: 32 word banks, conflict rounds, broadcast and read-modify-write.
module sct_lsu_smem
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;
#(
    parameter int unsigned BYTES = SMEM_BYTES
) (
    input logic clk_i,
    input logic rst_ni,

    output logic       free_o,
    input  logic       start_i,
    input  lsu_inst_t  inst_i,
    input  lane_mask_t lanes_i,
    input  warp_data_t addr_i,   // byte address in shared memory
    input  warp_data_t data_i,

    output logic                 wb_valid_o,
    output logic    [PART_W-1:0] wb_part_o,
    output lsu_wb_t              wb_o,
    input  logic                 wb_gnt_i
);

  localparam int unsigned SBANKS = 32;
  localparam int unsigned ROWS = BYTES / (SBANKS * 4);
  localparam int unsigned ROW_W = $clog2(ROWS);

  typedef logic [ROW_W-1:0] row_t;

  typedef enum logic [1:0] {
    SM_IDLE = 2'd0,
    SM_RUN  = 2'd1,
    SM_WB   = 2'd2
  } sm_state_e;

  sm_state_e        state_q;
  // The immediate and group mask are not used here.
  /* verilator lint_off UNUSEDSIGNAL */
  lsu_inst_t        inst_q;
  /* verilator lint_on UNUSEDSIGNAL */
  lane_mask_t       lanes_q;
  lane_mask_t       pend_q;
  logic       [4:0] bank_q                                        [WARP_SIZE];
  row_t             row_q                                         [WARP_SIZE];
  logic       [1:0] byte_q                                        [WARP_SIZE];
  warp_data_t       data_q;
  warp_data_t       gather_q;
  logic             round_q;  // a round's data returns this cycle
  lane_mask_t       served_q;
  row_t             bank_row_q                                    [   SBANKS];
  logic             write_phase_q;

  logic             is_load;
  logic             is_atomic;
  mem_size_e        size;

  assign is_load = (inst_q.mem.kind == MEM_LOAD);
  assign is_atomic = (inst_q.mem.kind != MEM_LOAD) && (inst_q.mem.kind != MEM_STORE);
  assign size = is_atomic ? SIZE_WORD : inst_q.mem.size;
  assign free_o = (state_q == SM_IDLE);

  // ROUND SELECTION
  // The lead of a bank is its lowest pending lane, found by a prefix OR. Bank and row
  // matches depend only on the loaded addresses and stay off the path through pend_q.
  function automatic lane_mask_t lower_lanes(input lane_mask_t hits);
    lane_mask_t span;

    span = hits;
    for (int step = 1; step < WARP_SIZE; step = step * 2) span = span | (span << step);
    return span << 1;
  endfunction

  lane_mask_t same_bank [WARP_SIZE];
  lane_mask_t same_row  [WARP_SIZE];
  lane_mask_t bank_lanes[   SBANKS];

  always_comb begin
    for (int l = 0; l < WARP_SIZE; l++) begin
      for (int k = 0; k < WARP_SIZE; k++) begin
        same_bank[l][k] = (bank_q[l] == bank_q[k]);
        same_row[l][k]  = (row_q[l] == row_q[k]);
      end
    end
    for (int b = 0; b < SBANKS; b++) begin
      for (int l = 0; l < WARP_SIZE; l++) bank_lanes[b][l] = (bank_q[l] == 5'(b));
    end
  end

  // Per lane, the pending lanes of its bank and their lead
  lane_mask_t served;
  lane_mask_t lane_lead[WARP_SIZE];

  always_comb begin
    for (int l = 0; l < WARP_SIZE; l++) begin
      lane_mask_t hits;

      hits = pend_q & same_bank[l];
      lane_lead[l] = hits & ~lower_lanes(hits);
      if (is_atomic) served[l] = pend_q[l] && lane_lead[l][l];
      else served[l] = pend_q[l] && ((lane_lead[l] & same_row[l]) != '0);
    end
  end

  // Per bank, the row of its lead
  row_t              bank_row  [SBANKS];
  logic [SBANKS-1:0] bank_read;
  logic              issue;

  always_comb begin
    for (int b = 0; b < SBANKS; b++) begin
      lane_mask_t cand;
      lane_mask_t lead;

      cand = pend_q & bank_lanes[b];
      lead = cand & ~lower_lanes(cand);
      bank_row[b] = '0;
      for (int l = 0; l < WARP_SIZE; l++) bank_row[b] = bank_row[b] | (lead[l] ? row_q[l] : '0);
      bank_read[b] = (cand != '0);
    end
  end

  // Loads start a round every cycle; stores and atomics alternate read and write.
  assign issue = (state_q == SM_RUN) && (pend_q != '0) && (is_load || !write_phase_q);

  // BANKS
  word_t              bank_rdata [SBANKS];
  word_t              bank_wdata [SBANKS];
  logic  [SBANKS-1:0] bank_write;

  for (genvar b = 0; b < SBANKS; b++) begin : g_bank
    sct_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(32)
    ) u_bank (
        .clk_i  (clk_i),
        .ce_i   ((issue && bank_read[b]) || bank_write[b]),
        .we_i   (bank_write[b]),
        .addr_i (bank_write[b] ? bank_row_q[b] : bank_row[b]),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // RETURNED ROUND
  warp_data_t lane_old;

  always_comb begin
    for (int l = 0; l < WARP_SIZE; l++) lane_old[l] = bank_rdata[bank_q[l]];
  end

  function automatic word_t amo_result(input amo_op_e op, input word_t old, input word_t src);
    case (op)
      AMO_SWAP: return src;
      AMO_ADD:  return old + src;
      AMO_XOR:  return old ^ src;
      AMO_AND:  return old & src;
      AMO_OR:   return old | src;
      AMO_MIN:  return ($signed(old) < $signed(src)) ? old : src;
      AMO_MAX:  return ($signed(old) > $signed(src)) ? old : src;
      AMO_MINU: return (old < src) ? old : src;
      AMO_MAXU: return (old > src) ? old : src;
      default:  return old;
    endcase
  endfunction

  // Per bank, the served lanes' operand and store bytes come from registers alone, so only the
  // atomic operation or the byte merge follows the bank read. An atomic round serves one lane
  // per bank, so its operand is an AND-OR select rather than the lane priority of the stores.
  word_t              bank_src    [SBANKS];
  word_t              bank_operand[SBANKS];
  logic  [       3:0] bank_bytes  [SBANKS];
  logic  [SBANKS-1:0] bank_used;

  always_comb begin
    for (int b = 0; b < SBANKS; b++) begin
      bank_used[b]    = 1'b0;
      bank_src[b]     = '0;
      bank_operand[b] = '0;
      bank_bytes[b]   = '0;
      for (int l = 0; l < WARP_SIZE; l++) begin
        if (served_q[l] && (bank_q[l] == 5'(b))) begin
          bank_used[b]    = 1'b1;
          bank_operand[b] = bank_operand[b] | data_q[l];
          for (int j = 0; j < 4; j++) begin
            logic hit;

            case (size)
              SIZE_BYTE: hit = (2'(j) == byte_q[l]);
              SIZE_HALF: hit = (2'(j) >> 1) == (byte_q[l] >> 1);
              default:   hit = 1'b1;
            endcase
            if (hit) begin
              bank_src[b][j*8+:8] = data_q[l][j*8+:8];
              bank_bytes[b][j]    = 1'b1;
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < SBANKS; b++) begin
      bank_write[b] = round_q && !is_load && bank_used[b];
      for (int j = 0; j < 4; j++) begin
        bank_wdata[b][j*8+:8] = bank_bytes[b][j] ? bank_src[b][j*8+:8] : bank_rdata[b][j*8+:8];
      end
      if (is_atomic && bank_used[b]) begin
        bank_wdata[b] = amo_result(inst_q.mem.amo, bank_rdata[b], bank_operand[b]);
      end
    end
  end

  // Sub-word store data is placed in its byte lanes before the merge.
  warp_data_t store_data;

  always_comb begin
    for (int l = 0; l < WARP_SIZE; l++) begin
      store_data[l] = data_i[l];
      if (inst_i.mem.kind == MEM_STORE) begin
        if (inst_i.mem.size == SIZE_BYTE) store_data[l] = {4{data_i[l][7:0]}};
        if (inst_i.mem.size == SIZE_HALF) store_data[l] = {2{data_i[l][15:0]}};
      end
    end
  end

  warp_data_t load_value;

  always_comb begin
    for (int l = 0; l < WARP_SIZE; l++) begin
      logic [15:0] shifted;

      shifted = 16'(lane_old[l] >> (8 * int'(byte_q[l])));
      case (size)
        SIZE_BYTE: load_value[l] = {{24{inst_q.mem.sign_ext && shifted[7]}}, shifted[7:0]};
        SIZE_HALF: load_value[l] = {{16{inst_q.mem.sign_ext && shifted[15]}}, shifted[15:0]};
        default:   load_value[l] = lane_old[l];
      endcase
      if (is_atomic && (inst_q.mem.kind == MEM_SC)) load_value[l] = 32'd1;
    end
  end

  // STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q       <= SM_IDLE;
      pend_q        <= '0;
      round_q       <= 1'b0;
      write_phase_q <= 1'b0;
    end else begin
      round_q <= issue;
      if (issue) pend_q <= pend_q & ~served;
      if (!is_load) write_phase_q <= issue;
      case (state_q)
        SM_IDLE: begin
          if (start_i) begin
            state_q <= SM_RUN;
            pend_q  <= lanes_i;
          end
        end
        SM_RUN: begin
          if ((pend_q == '0) && !round_q) state_q <= SM_WB;
        end
        SM_WB: begin
          if (wb_gnt_i) state_q <= SM_IDLE;
        end
        default: state_q <= SM_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      inst_q  <= inst_i;
      lanes_q <= lanes_i;
      data_q  <= store_data;
      for (int l = 0; l < WARP_SIZE; l++) begin
        bank_q[l] <= addr_i[l][6:2];
        row_q[l]  <= row_t'(addr_i[l] >> 7);
        byte_q[l] <= addr_i[l][1:0];
      end
    end
    if (issue) begin
      served_q <= served;
      for (int b = 0; b < SBANKS; b++) bank_row_q[b] <= bank_row[b];
    end
    if (round_q) begin
      for (int l = 0; l < WARP_SIZE; l++) begin
        if (served_q[l]) gather_q[l] <= load_value[l];
      end
    end
  end

  // WRITEBACK
  assign wb_valid_o = (state_q == SM_WB);
  assign wb_part_o  = inst_q.part;

  always_comb begin
    wb_o        = '0;
    wb_o.warp   = inst_q.lwarp;
    wb_o.rd     = inst_q.rd;
    wb_o.rd_we  = inst_q.rd_we && (inst_q.mem.kind != MEM_STORE);
    wb_o.mask   = (inst_q.mem.kind == MEM_STORE) ? '0 : lanes_q;
    wb_o.whole  = 1'b1;
    wb_o.data   = gather_q;
    wb_o.last   = 1'b1;
    wb_o.rclass = mem_class(inst_q.mem.kind);
  end

endmodule
