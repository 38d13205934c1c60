// Shared memory of the LSU: 32 word banks on macros, pipelined conflict rounds and writeback.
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
    output logic       spare_o,  // the spare register is empty
    input  logic       start_i,
    input  lsu_inst_t  inst_i,
    input  lane_mask_t lanes_i,
    input  warp_data_t addr_i,   // byte address in shared memory
    input  warp_data_t data_i,
    input  lsu_trap_t  trap_i,   // failed lanes, reported with the writeback

    output logic                   wb_valid_o,
    output logic      [PART_W-1:0] wb_part_o,
    output lsu_wb_t                wb_o,
    output lsu_trap_t              wb_trap_o,
    input  logic                   wb_gnt_i,

    output logic round_o,
    output logic busy_o
);

  localparam int unsigned SBANKS = 32;
  localparam int unsigned ROWS = BYTES / (SBANKS * 4);
  localparam int unsigned ROW_W = $clog2(ROWS);

  typedef logic [ROW_W-1:0] row_t;

  typedef struct packed {
    logic [4:0] bank;
    row_t       row;
    logic [1:0] offset;
    word_t      data;
  } lane_t;

  typedef lane_t [WARP_SIZE-1:0] warp_lanes_t;

  typedef struct packed {
    lsu_inst_t  inst;
    lane_mask_t lanes;
    lsu_trap_t  trap;
  } head_t;

  // HAND-OVER
  // Sub-word store data is placed in its byte lanes before the merge.
  head_t       in_head;
  warp_lanes_t in_lanes;

  always_comb begin
    in_head.inst  = inst_i;
    in_head.lanes = lanes_i;
    in_head.trap  = trap_i;
    for (int l = 0; l < WARP_SIZE; l++) begin
      in_lanes[l].bank   = addr_i[l][6:2];
      in_lanes[l].row    = row_t'(addr_i[l] >> 7);
      in_lanes[l].offset = addr_i[l][1:0];
      in_lanes[l].data   = data_i[l];
      if (inst_i.mem.kind == MEM_STORE) begin
        if (inst_i.mem.size == SIZE_BYTE) in_lanes[l].data = {4{data_i[l][7:0]}};
        if (inst_i.mem.size == SIZE_HALF) in_lanes[l].data = {2{data_i[l][15:0]}};
      end
    end
  end

  // WAITING, SPARE AND ROUND REGISTERS
  // The spare register queues behind the waiting register. The LSU keeps it for a replay woken
  // for shared memory while one waits, so that the replay finds room however the fresh
  // hand-overs have filled the waiting register.
  logic        wait_valid_q;
  head_t       wait_head_q;
  warp_lanes_t wait_lanes_q;
  logic        spare_valid_q;
  head_t       spare_head_q;
  warp_lanes_t spare_lanes_q;
  logic        push;
  logic        push_wait;
  logic        push_spare;
  logic        round_valid_q;
  head_t       round_head_q;
  warp_lanes_t round_lanes_q;
  lane_mask_t  pend_q;

  logic        issue;
  logic        round_last;
  logic        round_free;
  logic        take_wait;
  logic        take_input;
  lane_mask_t  served;

  assign free_o     = !wait_valid_q;
  assign spare_o    = !spare_valid_q;
  assign round_free = !round_valid_q || (issue && round_last);
  assign take_wait  = wait_valid_q && round_free;
  assign take_input = start_i && round_free && !wait_valid_q;
  assign push       = start_i && !take_input;
  assign push_wait  = push && (take_wait ? !spare_valid_q : !wait_valid_q);
  assign push_spare = push && !push_wait;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      round_valid_q <= 1'b0;
      pend_q        <= '0;
    end else begin
      if (push_wait || (take_wait && spare_valid_q)) wait_valid_q <= 1'b1;
      else if (take_wait) wait_valid_q <= 1'b0;
      if (push_spare) spare_valid_q <= 1'b1;
      else if (take_wait) spare_valid_q <= 1'b0;
      if (round_free) round_valid_q <= take_wait || take_input;
      if (take_wait) pend_q <= wait_head_q.lanes;
      else if (take_input) pend_q <= lanes_i;
      else if (issue) pend_q <= pend_q & ~served;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_wait) begin
      wait_head_q  <= in_head;
      wait_lanes_q <= in_lanes;
    end else if (take_wait) begin
      wait_head_q  <= spare_head_q;
      wait_lanes_q <= spare_lanes_q;
    end
    if (push_spare) begin
      spare_head_q  <= in_head;
      spare_lanes_q <= in_lanes;
    end
    if (take_wait) begin
      round_head_q  <= wait_head_q;
      round_lanes_q <= wait_lanes_q;
    end else if (take_input) begin
      round_head_q  <= in_head;
      round_lanes_q <= in_lanes;
    end
  end

  // Read only by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        is_load;
  logic [31:2] round_word[WARP_SIZE];
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int l = 0; l < WARP_SIZE; l++)
    round_word[l] = 30'({round_lanes_q[l].row, round_lanes_q[l].bank});
  end

  logic      is_atomic;
  logic      is_word_store;
  logic      is_rmw;
  mem_size_e size;

  assign is_load = (round_head_q.inst.mem.kind == MEM_LOAD);
  assign is_atomic = (round_head_q.inst.mem.kind != MEM_LOAD) &&
      (round_head_q.inst.mem.kind != MEM_STORE);
  assign size = is_atomic ? SIZE_WORD : round_head_q.inst.mem.size;
  assign is_word_store = (round_head_q.inst.mem.kind == MEM_STORE) && (size == SIZE_WORD);
  assign is_rmw = is_atomic || ((round_head_q.inst.mem.kind == MEM_STORE) && (size != SIZE_WORD));

  // DATA STAGE STATE USED BY THE ROUND
  logic              d_valid_q;
  logic              d_last_q;
  logic              d_rmw_q;
  logic [SBANKS-1:0] d_used_q;
  row_t              d_row_q    [SBANKS];
  logic [SBANKS-1:0] write_pend;

  always_comb begin
    for (int b = 0; b < SBANKS; b++) write_pend[b] = d_valid_q && d_rmw_q && d_used_q[b];
  end

  // RESULT STALL
  // Taken from registers alone, so that no grant reaches the bank enables. A last round in the
  // data stage beside a full result register may leave its instruction in the gather register.
  logic res_valid_q;
  logic gather_hold_q;
  logic stall;

  assign stall = gather_hold_q || (res_valid_q && d_valid_q && d_last_q);
  assign issue = round_valid_q && !stall;

  // ROUND SELECTION
  // The lead of a bank is its lowest pending lane, found by a prefix OR. Bank and row matches
  // depend only on the round register and stay off the path through pend_q.
  function automatic lane_mask_t lower_lanes(input lane_mask_t hits);
    lane_mask_t span;

    span = hits;
    for (int step = 1; step < WARP_SIZE; step = step * 2) span = span | (span << step);
    return span << 1;
  endfunction

  function automatic lane_mask_t upper_lanes(input lane_mask_t hits);
    lane_mask_t span;

    span = hits;
    for (int step = 1; step < WARP_SIZE; step = step * 2) span = span | (span >> step);
    return span >> 1;
  endfunction

  lane_mask_t same_bank [WARP_SIZE];
  lane_mask_t same_row  [WARP_SIZE];
  lane_mask_t bank_lanes[   SBANKS];

  always_comb begin
    for (int l = 0; l < WARP_SIZE; l++) begin
      for (int k = 0; k < WARP_SIZE; k++) begin
        same_bank[l][k] = (round_lanes_q[l].bank == round_lanes_q[k].bank);
        same_row[l][k]  = (round_lanes_q[l].row == round_lanes_q[k].row);
      end
    end
    for (int b = 0; b < SBANKS; b++) begin
      for (int l = 0; l < WARP_SIZE; l++) bank_lanes[b][l] = (round_lanes_q[l].bank == 5'(b));
    end
  end

  // A lane waits while its bank is written by the data stage, unless it reads the written word.
  lane_mask_t blocked;

  always_comb begin
    for (int l = 0; l < WARP_SIZE; l++) begin
      blocked[l] = write_pend[round_lanes_q[l].bank] &&
          (is_word_store || (round_lanes_q[l].row != d_row_q[round_lanes_q[l].bank]));
    end
  end

  always_comb begin
    for (int l = 0; l < WARP_SIZE; l++) begin
      lane_mask_t hits;
      lane_mask_t lead;

      hits = pend_q & same_bank[l];
      lead = hits & ~lower_lanes(hits);
      if (is_atomic) served[l] = pend_q[l] && lead[l] && !blocked[l];
      else served[l] = pend_q[l] && ((lead & same_row[l]) != '0) && !blocked[l];
    end
  end

  assign round_last = ((pend_q & ~served) == '0);

  // Per bank, the lead's row, and whether the round reads it through the forward register
  row_t              bank_row     [SBANKS];
  logic [SBANKS-1:0] bank_pending;
  logic [SBANKS-1:0] bank_served;
  logic [SBANKS-1:0] bank_forward;

  always_comb begin
    for (int b = 0; b < SBANKS; b++) begin
      lane_mask_t cand;
      lane_mask_t lead;

      cand = pend_q & bank_lanes[b];
      lead = cand & ~lower_lanes(cand);
      bank_row[b] = '0;
      for (int l = 0; l < WARP_SIZE; l++)
      bank_row[b] = bank_row[b] | (lead[l] ? round_lanes_q[l].row : '0);
      bank_pending[b] = (cand != '0);
      bank_served[b]  = ((served & bank_lanes[b]) != '0);
      bank_forward[b] = write_pend[b] && bank_served[b];
    end
  end

  // Per bank and byte, the highest served lane writing it. An atomic round serves one lane per
  // bank, so the same select gives its operand.
  logic  [3:0] lane_bytes[WARP_SIZE];
  word_t       bank_src  [   SBANKS];
  logic  [3:0] bank_bytes[   SBANKS];

  always_comb begin
    for (int l = 0; l < WARP_SIZE; l++) begin
      for (int j = 0; j < 4; j++) begin
        case (size)
          SIZE_BYTE: lane_bytes[l][j] = (2'(j) == round_lanes_q[l].offset);
          SIZE_HALF: lane_bytes[l][j] = ((2'(j) >> 1) == (round_lanes_q[l].offset >> 1));
          default:   lane_bytes[l][j] = 1'b1;
        endcase
      end
    end
    for (int b = 0; b < SBANKS; b++) begin
      bank_src[b] = '0;
      for (int j = 0; j < 4; j++) begin
        lane_mask_t writers;
        lane_mask_t top;

        for (int l = 0; l < WARP_SIZE; l++)
        writers[l] = served[l] && bank_lanes[b][l] && lane_bytes[l][j];
        top = writers & ~upper_lanes(writers);
        for (int l = 0; l < WARP_SIZE; l++) begin
          if (top[l]) bank_src[b][j*8+:8] = bank_src[b][j*8+:8] | round_lanes_q[l].data[j*8+:8];
        end
        bank_bytes[b][j] = (writers != '0);
      end
    end
  end

  // BANKS
  // A bank written by the data stage gives its port to that write. Reads of a stalled round are
  // harmless and are not gated, but its word-store writes are.
  word_t              bank_rdata[SBANKS];
  word_t              d_wdata   [SBANKS];
  logic  [SBANKS-1:0] bank_ce;
  logic  [SBANKS-1:0] bank_we;
  row_t               bank_addr [SBANKS];
  word_t              bank_wdata[SBANKS];

  always_comb begin
    for (int b = 0; b < SBANKS; b++) begin
      bank_ce[b]    = write_pend[b] || (round_valid_q && bank_pending[b]);
      bank_we[b]    = write_pend[b] || (issue && is_word_store && bank_pending[b]);
      bank_addr[b]  = write_pend[b] ? d_row_q[b] : bank_row[b];
      bank_wdata[b] = write_pend[b] ? d_wdata[b] : bank_src[b];
    end
  end

  for (genvar b = 0; b < SBANKS; b++) begin : g_bank
    sct_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(32),
        .MACRO(SMEM_MACROS)
    ) u_bank (
        .clk_i  (clk_i),
        .ce_i   (bank_ce[b]),
        .we_i   (bank_we[b]),
        .addr_i (bank_addr[b]),
        .wdata_i(bank_wdata[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // DATA STAGE
  head_t                   d_head_q;
  lane_mask_t              d_served_q;
  logic       [       4:0] d_bank_q    [WARP_SIZE];
  logic       [       1:0] d_offset_q  [WARP_SIZE];
  word_t                   d_src_q     [   SBANKS];
  logic       [       3:0] d_bytes_q   [   SBANKS];
  logic       [SBANKS-1:0] d_forward_q;
  word_t                   forward_q   [   SBANKS];
  logic                    round_any;

  assign round_any = issue && (served != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) d_valid_q <= 1'b0;
    else d_valid_q <= round_any;
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      d_head_q    <= round_head_q;
      d_last_q    <= round_last;
      d_rmw_q     <= is_rmw;
      d_served_q  <= served;
      d_used_q    <= bank_served;
      d_forward_q <= bank_forward;
      for (int l = 0; l < WARP_SIZE; l++) begin
        d_bank_q[l]   <= round_lanes_q[l].bank;
        d_offset_q[l] <= round_lanes_q[l].offset;
      end
      for (int b = 0; b < SBANKS; b++) begin
        d_row_q[b]   <= bank_row[b];
        d_src_q[b]   <= bank_src[b];
        d_bytes_q[b] <= bank_bytes[b];
      end
    end
    for (int b = 0; b < SBANKS; b++) begin
      if (write_pend[b]) forward_q[b] <= d_wdata[b];
    end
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

  logic      d_atomic;
  mem_size_e d_size;
  word_t     d_old    [SBANKS];

  assign d_atomic = (d_head_q.inst.mem.kind != MEM_LOAD) && (d_head_q.inst.mem.kind != MEM_STORE);
  assign d_size   = d_atomic ? SIZE_WORD : d_head_q.inst.mem.size;

  always_comb begin
    for (int b = 0; b < SBANKS; b++) begin
      d_old[b] = d_forward_q[b] ? forward_q[b] : bank_rdata[b];
      for (int j = 0; j < 4; j++) begin
        d_wdata[b][j*8+:8] = d_bytes_q[b][j] ? d_src_q[b][j*8+:8] : d_old[b][j*8+:8];
      end
      if (d_atomic) d_wdata[b] = amo_result(d_head_q.inst.mem.amo, d_old[b], d_src_q[b]);
    end
  end

  // Per lane, the value of its word before the round
  warp_data_t d_value;

  always_comb begin
    for (int l = 0; l < WARP_SIZE; l++) begin
      word_t        old;
      logic  [15:0] shifted;

      old     = d_old[d_bank_q[l]];
      shifted = 16'(old >> (8 * int'(d_offset_q[l])));
      case (d_size)
        SIZE_BYTE: d_value[l] = {{24{d_head_q.inst.mem.sign_ext && shifted[7]}}, shifted[7:0]};
        SIZE_HALF: d_value[l] = {{16{d_head_q.inst.mem.sign_ext && shifted[15]}}, shifted[15:0]};
        default:   d_value[l] = old;
      endcase
    end
  end

  // GATHER AND RESULT REGISTERS
  warp_data_t gather_q;
  warp_data_t merged;
  head_t      res_head_q;
  warp_data_t res_data_q;
  logic       d_finish;
  logic       d_present;

  always_comb begin
    for (int l = 0; l < WARP_SIZE; l++) merged[l] = d_served_q[l] ? d_value[l] : gather_q[l];
  end

  assign d_finish  = d_valid_q && d_last_q;
  assign d_present = d_finish && !res_valid_q && !gather_hold_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      res_valid_q   <= 1'b0;
      gather_hold_q <= 1'b0;
    end else begin
      if (res_valid_q) begin
        if (wb_gnt_i) res_valid_q <= 1'b0;
      end else if (d_present && !wb_gnt_i) begin
        res_valid_q <= 1'b1;
      end
      if (d_finish && res_valid_q) gather_hold_q <= 1'b1;
      else if (gather_hold_q && !res_valid_q && wb_gnt_i) gather_hold_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d_valid_q) gather_q <= merged;
    if (d_present) begin
      res_head_q <= d_head_q;
      res_data_q <= merged;
    end
  end

  // WRITEBACK
  // A held gather register keeps its instruction's head in the data stage, because no round
  // starts while it holds.
  head_t      out_head;
  warp_data_t out_data;

  always_comb begin
    if (res_valid_q) begin
      out_head = res_head_q;
      out_data = res_data_q;
    end else begin
      out_head = d_head_q;
      out_data = gather_hold_q ? gather_q : merged;
    end
  end

  assign wb_valid_o = res_valid_q || gather_hold_q || d_present;
  assign wb_part_o  = out_head.inst.part;
  assign wb_trap_o  = out_head.trap;

  always_comb begin
    wb_o        = '0;
    wb_o.warp   = out_head.inst.lwarp;
    wb_o.rd     = out_head.inst.rd;
    wb_o.rd_we  = out_head.inst.rd_we && (out_head.inst.mem.kind != MEM_STORE);
    wb_o.mask   = (out_head.inst.mem.kind == MEM_STORE) ? '0 : out_head.lanes;
    wb_o.whole  = 1'b1;
    wb_o.data   = out_data;
    wb_o.last   = 1'b1;
    wb_o.rclass = mem_class(out_head.inst.mem.kind);
  end

  // COUNTER STROBES
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      round_o <= 1'b0;
      busy_o  <= 1'b0;
    end else begin
      round_o <= round_any;
      busy_o  <= wait_valid_q || spare_valid_q || round_valid_q || d_valid_q || gather_hold_q || res_valid_q;
    end
  end

endmodule
