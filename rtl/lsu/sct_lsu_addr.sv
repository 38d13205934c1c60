// LSU input registers, address generation and the per-lane address checks.
module sct_lsu_addr
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_mem_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    sct_lsu_in_if.lsu pipe[NUM_PARTITIONS],
    sct_ctx_if.reader ctx,

    // ADDRESS STAGE
    output logic       valid_o,
    input  logic       take_i,   // the instruction moves to the check stage at this edge
    output lsu_inst_t  inst_o,
    output warp_data_t addr_o,
    output warp_data_t data_o,
    output mem_size_e  size_o,
    output lane_mask_t mis_o,    // misaligned lanes
    output lane_mask_t range_o,  // shared lanes past the CTA's window
    output lane_mask_t go_o,     // lanes with no fault
    output warp_data_t phys_o    // shared-memory byte address of each lane
);

  // INPUT REGISTERS
  logic       [NUM_PARTITIONS-1:0] in_full_q;
  lsu_inst_t                       in_inst_q [NUM_PARTITIONS];
  warp_data_t                      in_a_q    [NUM_PARTITIONS];
  warp_data_t                      in_b_q    [NUM_PARTITIONS];

  lsu_inst_t                       port_inst [NUM_PARTITIONS];
  warp_data_t                      port_a    [NUM_PARTITIONS];
  warp_data_t                      port_b    [NUM_PARTITIONS];
  logic       [NUM_PARTITIONS-1:0] fire;
  logic       [NUM_PARTITIONS-1:0] direct;
  logic       [NUM_PARTITIONS-1:0] in_take;

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_port
    // Ready comes from registered state only, so no path runs back from the L1D decision.
    assign pipe[p].ready = !in_full_q[p];
    assign fire[p] = pipe[p].valid && !in_full_q[p];

    always_comb begin
      port_inst[p]        = '0;
      port_inst[p].part   = PART_W'(p);
      port_inst[p].lwarp  = pipe[p].warp;
      port_inst[p].warp   = global_of(p, pipe[p].warp);
      port_inst[p].mem    = pipe[p].uop.mem;
      port_inst[p].rd     = pipe[p].uop.rd;
      port_inst[p].rd_we  = pipe[p].uop.rd_we;
      port_inst[p].imm    = pipe[p].uop.imm;
      port_inst[p].pc     = pipe[p].pc;
      port_inst[p].mask   = pipe[p].mask;
      port_inst[p].replay = pipe[p].replay;
      port_inst[p].seq    = pipe[p].seq;
    end

    assign port_a[p] = pipe[p].a;
    assign port_b[p] = pipe[p].b;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        in_full_q[p] <= 1'b0;
      end else if (fire[p] && !direct[p]) begin
        in_full_q[p] <= 1'b1;
      end else if (in_take[p]) begin
        in_full_q[p] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (fire[p] && !direct[p]) begin
        in_inst_q[p] <= port_inst[p];
        in_a_q[p]    <= port_a[p];
        in_b_q[p]    <= port_b[p];
      end
    end
  end

  // SOURCE PICK
  // A full input register goes ahead of every transfer, and partitions alternate.
  logic                      valid_q;
  logic                      load;
  logic                      from_reg;
  logic [NUM_PARTITIONS-1:0] cand;
  logic [NUM_PARTITIONS-1:0] pick;
  logic                      turn_q;

  assign from_reg = |in_full_q;
  assign cand = from_reg ? in_full_q : fire;
  assign load = (|cand) && (!valid_q || take_i);

  always_comb begin
    pick = '0;
    if ((NUM_PARTITIONS > 1) && cand[NUM_PARTITIONS-1] && (turn_q || !cand[0])) begin
      pick[NUM_PARTITIONS-1] = 1'b1;
    end else begin
      pick[0] = cand[0];
    end
  end

  assign in_take = (load && from_reg) ? pick : '0;
  assign direct  = (load && !from_reg) ? pick : '0;

  lsu_inst_t  src_inst;
  warp_data_t src_a;
  warp_data_t src_b;

  always_comb begin
    src_inst = '0;
    src_a    = '0;
    src_b    = '0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (pick[p]) begin
        src_inst = from_reg ? in_inst_q[p] : port_inst[p];
        src_a    = from_reg ? in_a_q[p] : port_a[p];
        src_b    = from_reg ? in_b_q[p] : port_b[p];
      end
    end
  end

  // ADDRESS STAGE
  lsu_inst_t  inst_q;
  warp_data_t addr_q;
  warp_data_t data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      turn_q  <= 1'b0;
    end else begin
      if (load) begin
        valid_q <= 1'b1;
        turn_q  <= pick[0];
      end else if (take_i) begin
        valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      inst_q <= src_inst;
      data_q <= src_b;
      for (int l = 0; l < WARP_SIZE; l++) addr_q[l] <= src_a[l] + src_inst.imm;
    end
  end

  assign valid_o = valid_q;
  assign inst_o  = inst_q;
  assign addr_o  = addr_q;
  assign data_o  = data_q;

  // LANE CHECKS
  logic                   fence;
  logic [SMEM_ADDR_W-1:0] smem_base;
  logic [SMEM_ADDR_W-1:0] smem_bytes;

  assign fence      = (inst_q.mem.kind == MEM_FENCE);
  assign smem_base  = ctx.ctx[inst_q.warp].smem_base;
  assign smem_bytes = ctx.ctx[inst_q.warp].smem_bytes;

  always_comb begin
    if ((inst_q.mem.kind == MEM_LOAD) || (inst_q.mem.kind == MEM_STORE)) size_o = inst_q.mem.size;
    else size_o = SIZE_WORD;
  end

  // Misalignment is reported ahead of the range check, and a lane gets one cause only.
  always_comb begin
    for (int l = 0; l < WARP_SIZE; l++) begin
      logic [32:0] end_byte;
      logic        active;

      active = inst_q.mask[l] && !fence;
      mis_o[l] = active && (((size_o == SIZE_HALF) && addr_q[l][0]) ||
          ((size_o == SIZE_WORD) && (addr_q[l][1:0] != 2'b00)));
      case (size_o)
        SIZE_BYTE: end_byte = {1'b0, addr_q[l]} + 33'd1;
        SIZE_HALF: end_byte = {1'b0, addr_q[l]} + 33'd2;
        default:   end_byte = {1'b0, addr_q[l]} + 33'd4;
      endcase
      range_o[l] = active && !mis_o[l] && inst_q.mem.shared && (end_byte > 33'(smem_bytes));
      go_o[l] = active && !mis_o[l] && !range_o[l];
      phys_o[l] = 32'(smem_base) + 32'(addr_q[l][SMEM_ADDR_W-1:0]);
    end
  end

endmodule
