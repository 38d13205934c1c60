// Front end: warp PCs, instruction cache lookup, decode and instruction buffers.
module sct_fetch
  import sct_cfg_pkg::*;
  import sct_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    sct_warp_ctl_if.unit  warp_ctl,
    sct_redirect_if.fetch redirect[NUM_PARTITIONS],
    sct_ibuf_if.fetch     ibuf    [NUM_PARTITIONS],
    sct_refill_if.fetch   refill,
    sct_ctrl_if.fetch     ctrl,
    sct_perf_mem_if.fetch perf
);

  localparam int unsigned REFILL_W = $clog2(NUM_REFILL);
  localparam int unsigned EPOCH_W = 2;
  localparam int unsigned PACKET_W = 64;
  localparam int unsigned PACKETS_PER_ROW = AXI_DATA_W / PACKET_W;

  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [1:0] count_t;

  // WARP STATE
  word_t pc_q[NUM_WARPS];
  lane_mask_t mask_q[NUM_WARPS];
  logic [5:0] reg_limit_q[NUM_WARPS];  // R / 2
  epoch_t epoch_q[NUM_WARPS];
  logic [REFILL_W-1:0] wait_id_q[NUM_WARPS];
  logic [NUM_WARPS-1:0] running_q;  // redirected and not halted since
  logic [NUM_WARPS-1:0] waiting_q;  // for a refill entry
  logic [NUM_WARPS-1:0] wait_line_q;  // the entry refills the warp's own line
  logic [NUM_WARPS-1:0] fault_q;  // the refill it waited for had an error
  logic [NUM_WARPS-1:0] inflight_q;  // one packet at most per warp
  ibuf_entry_t buf_q[NUM_WARPS][IBUF_DEPTH];
  count_t count_q[NUM_WARPS];

  // REDIRECTS BY CORE-WIDE SLOT
  logic [NUM_WARPS-1:0] redirect_hit;
  word_t redirect_pc[NUM_WARPS];
  lane_mask_t redirect_mask[NUM_WARPS];
  logic [NUM_WARPS-1:0] pop_hit;

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_part
    for (genvar l = 0; l < WARPS_PER_PARTITION; l++) begin : g_local
      localparam int unsigned W = l * NUM_PARTITIONS + p;

      assign redirect_hit[W] = redirect[p].valid && (redirect[p].warp == lwarp_id_t'(l));
      assign redirect_pc[W] = redirect[p].pc;
      assign redirect_mask[W] = redirect[p].mask;
      assign pop_hit[W] = ibuf[p].pop && (ibuf[p].pop_warp == lwarp_id_t'(l));

      assign ibuf[p].head_valid[l] = (count_q[W] != '0) && !warp_ctl.abort[W];
      assign ibuf[p].head[l] = buf_q[W][0];
    end
  end

  // PIPELINE REGISTERS
  logic s1_valid_q;
  warp_id_t s1_warp_q;
  word_t s1_pc_q;
  epoch_t s1_epoch_q;

  logic s2_valid_q;
  logic s2_fault_q;
  warp_id_t s2_warp_q;
  word_t s2_pc_q;
  epoch_t s2_epoch_q;

  // PICK
  logic [NUM_WARPS-1:0] eligible;
  logic [NUM_WARPS-1:0] rr_mask_q;
  logic pick_valid;
  warp_id_t pick_warp;
  logic s0_fire;
  logic s1_fire;

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_eligible
    assign eligible[w] = running_q[w] && !waiting_q[w] && !inflight_q[w] &&
        !warp_ctl.abort[w] && (count_q[w] != count_t'(IBUF_DEPTH));
  end

  // Round-robin: warps above the last pick first, then from the bottom.
  always_comb begin
    logic [NUM_WARPS-1:0] upper;
    upper = eligible & rr_mask_q;
    pick_valid = |eligible;
    pick_warp = '0;
    for (int w = NUM_WARPS - 1; w >= 0; w--) begin
      if (eligible[w]) pick_warp = warp_id_t'(w);
    end
    if (|upper) begin
      for (int w = NUM_WARPS - 1; w >= 0; w--) begin
        if (upper[w]) pick_warp = warp_id_t'(w);
      end
    end
  end

  assign s1_fire = s1_valid_q && !refill.rsp_valid;
  assign s0_fire = pick_valid && (!s1_valid_q || s1_fire);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rr_mask_q <= '0;
    end else if (s0_fire) begin
      for (int w = 0; w < NUM_WARPS; w++) rr_mask_q[w] <= (w > int'(pick_warp));
    end
  end

  // STAGE 1: TAG LOOKUP
  logic s1_live;
  logic s1_fault;
  logic lookup_valid;
  logic lookup_hit;
  logic lookup_wait;
  logic lookup_wait_line;
  logic [REFILL_W-1:0] lookup_wait_id;
  logic [AXI_DATA_W-1:0] row_data;
  logic done_valid;
  logic [REFILL_W-1:0] done_id;
  logic done_err;

  assign s1_live = s1_fire && (s1_epoch_q == epoch_q[s1_warp_q]) && !warp_ctl.abort[s1_warp_q];
  assign s1_fault = fault_q[s1_warp_q];
  assign lookup_valid = s1_live && !s1_fault;

  sct_fetch_icache u_icache (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lookup_valid_i    (lookup_valid),
      .lookup_addr_i     (s1_pc_q[31:5]),
      .lookup_hit_o      (lookup_hit),
      .lookup_wait_o     (lookup_wait),
      .lookup_wait_line_o(lookup_wait_line),
      .lookup_wait_id_o  (lookup_wait_id),
      .rdata_o           (row_data),
      .done_valid_o      (done_valid),
      .done_id_o         (done_id),
      .done_err_o        (done_err),
      .inval_i           (ctrl.icache_inval),
      .busy_o            (ctrl.icache_busy),
      .refill            (refill)
  );

  assign perf.icache_hit  = lookup_valid && lookup_hit;
  assign perf.icache_miss = lookup_valid && !lookup_hit;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      if (s0_fire) s1_valid_q <= 1'b1;
      else if (s1_fire) s1_valid_q <= 1'b0;
      s2_valid_q <= s1_live && (s1_fault || lookup_hit);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_fire) begin
      s1_warp_q  <= pick_warp;
      s1_pc_q    <= pc_q[pick_warp];
      s1_epoch_q <= epoch_q[pick_warp];
    end
    if (s1_fire) begin
      s2_warp_q  <= s1_warp_q;
      s2_pc_q    <= s1_pc_q;
      s2_epoch_q <= s1_epoch_q;
      s2_fault_q <= s1_fault;
    end
  end

  // STAGE 2: DECODE
  logic [PACKET_W-1:0] packet;
  uop_t dec_uop[2];
  uop_t fault_uop;

  always_comb begin
    packet = '0;
    for (int i = 0; i < PACKETS_PER_ROW; i++) begin
      if (s2_pc_q[4:3] == 2'(i)) packet = row_data[i*PACKET_W+:PACKET_W];
    end
  end

  always_comb begin
    fault_uop = '0;
    fault_uop.pipe = PIPE_NONE;
    fault_uop.ctrl = 1'b1;
    fault_uop.trap = CAUSE_FETCH_FAULT;
  end

  // The lower decoder takes the word at the PC, which is the upper half for an odd word address.
  sct_fetch_decode u_decode_first (
      .inst_i(s2_pc_q[2] ? packet[63:32] : packet[31:0]),
      .reg_limit_i(reg_limit_q[s2_warp_q]),
      .uop_o(dec_uop[0])
  );

  sct_fetch_decode u_decode_second (
      .inst_i(packet[63:32]),
      .reg_limit_i(reg_limit_q[s2_warp_q]),
      .uop_o(dec_uop[1])
  );

  // STAGE 3: BUFFER WRITE
  logic s3_valid_q;
  warp_id_t s3_warp_q;
  word_t s3_pc_q;
  word_t s3_pc_one_q;  // PC + 4
  word_t s3_pc_two_q;  // PC + 8
  epoch_t s3_epoch_q;
  uop_t wr_uop[2];
  logic wr_second;  // the packet holds a second instruction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) s3_valid_q <= 1'b0;
    else s3_valid_q <= s2_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_warp_q <= s2_warp_q;
      s3_pc_q <= s2_pc_q;
      s3_pc_one_q <= s2_pc_q + 32'd4;
      s3_pc_two_q <= s2_pc_q + 32'd8;
      s3_epoch_q <= s2_epoch_q;
      wr_uop[0] <= s2_fault_q ? fault_uop : dec_uop[0];
      wr_uop[1] <= dec_uop[1];
      wr_second <= !s2_fault_q && !s2_pc_q[2];
    end
  end

  logic   wr_live;
  count_t wr_room;
  count_t wr_take;
  logic   wr_halt;

  assign wr_live = s3_valid_q && (s3_epoch_q == epoch_q[s3_warp_q]) && !warp_ctl.abort[s3_warp_q];
  assign wr_room = count_t'(IBUF_DEPTH) - count_q[s3_warp_q] + count_t'(pop_hit[s3_warp_q]);

  // A control instruction ends the packet; the second slot goes only where there is room.
  always_comb begin
    wr_take = 2'd1;
    if (wr_second && !wr_uop[0].ctrl && wr_room == 2'd2) wr_take = 2'd2;
    wr_halt = wr_uop[0].ctrl || (wr_take == 2'd2 && wr_uop[1].ctrl);
  end

  // WARP STATE UPDATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q  <= '0;
      waiting_q  <= '0;
      wait_line_q <= '0;
      fault_q    <= '0;
      inflight_q <= '0;
      for (int w = 0; w < NUM_WARPS; w++) begin
        epoch_q[w] <= '0;
        count_q[w] <= '0;
      end
    end else begin
      // packet lifetime
      if (s0_fire) inflight_q[pick_warp] <= 1'b1;
      if (s1_fire && !(s1_live && (s1_fault || lookup_hit))) inflight_q[s1_warp_q] <= 1'b0;
      if (s3_valid_q) inflight_q[s3_warp_q] <= 1'b0;

      // misses and fills
      if (s1_live && s1_fault) fault_q[s1_warp_q] <= 1'b0;
      if (lookup_wait) begin
        waiting_q[s1_warp_q]   <= 1'b1;
        wait_line_q[s1_warp_q] <= lookup_wait_line;
      end
      if (done_valid) begin
        for (int w = 0; w < NUM_WARPS; w++) begin
          if (waiting_q[w] && wait_id_q[w] == done_id) begin
            waiting_q[w] <= 1'b0;
            if (done_err && wait_line_q[w]) fault_q[w] <= 1'b1;
          end
        end
      end

      // buffer occupancy
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (pop_hit[w]) count_q[w] <= count_q[w] - 1'b1;
      end
      if (wr_live)
        count_q[s3_warp_q] <= count_q[s3_warp_q] - count_t'(pop_hit[s3_warp_q]) + wr_take;
      if (wr_live && wr_halt) running_q[s3_warp_q] <= 1'b0;

      for (int w = 0; w < NUM_WARPS; w++) begin
        if (redirect_hit[w]) running_q[w] <= 1'b1;
        if (warp_ctl.abort[w]) count_q[w] <= '0;
      end

      // launch
      if (warp_ctl.init_valid) begin
        running_q[warp_ctl.init_warp] <= 1'b0;
        waiting_q[warp_ctl.init_warp] <= 1'b0;
        fault_q[warp_ctl.init_warp]   <= 1'b0;
        count_q[warp_ctl.init_warp]   <= '0;
        epoch_q[warp_ctl.init_warp]   <= epoch_q[warp_ctl.init_warp] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_wait) wait_id_q[s1_warp_q] <= lookup_wait_id;
    // Both next PCs are added a stage early, because wr_take waits on the scheduler's pop.
    if (wr_live) pc_q[s3_warp_q] <= (wr_take == 2'd2) ? s3_pc_two_q : s3_pc_one_q;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (redirect_hit[w]) begin
        pc_q[w]   <= redirect_pc[w];
        mask_q[w] <= redirect_mask[w];
      end
    end
    if (warp_ctl.init_valid) reg_limit_q[warp_ctl.init_warp] <= warp_ctl.init_regs[6:1];
  end

  // INSTRUCTION BUFFERS
  ibuf_entry_t wr_entry[2];

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      wr_entry[i].uop  = wr_uop[i];
      wr_entry[i].mask = mask_q[s3_warp_q];
    end
    wr_entry[0].pc = s3_pc_q;
    wr_entry[1].pc = s3_pc_one_q;
  end

  logic [NUM_WARPS-1:0] buf_write;
  count_t buf_kept[NUM_WARPS];

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      buf_write[w] = wr_live && (s3_warp_q == warp_id_t'(w));
      buf_kept[w]  = count_q[w] - count_t'(pop_hit[w]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (pop_hit[w]) buf_q[w][0] <= buf_q[w][1];
      if (buf_write[w]) begin
        if (buf_kept[w] == '0) begin
          buf_q[w][0] <= wr_entry[0];
          if (wr_take == 2'd2) buf_q[w][1] <= wr_entry[1];
        end else begin
          buf_q[w][1] <= wr_entry[0];
        end
      end
    end
  end

endmodule
