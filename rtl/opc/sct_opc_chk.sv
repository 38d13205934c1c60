// Assertions on the operand collector, bound into every sct_opc.
module sct_opc_chk
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_opc_pkg::*;
#(
    parameter int unsigned COLLECT_BOUND = 512  // counted cycles from issue to collected
) (
    input logic clk_i,
    input logic rst_ni,

    // BANKS
    input logic [NUM_WB-1:0] write_grant[NUM_BANKS],
    input logic [NUM_CU*NUM_OPS-1:0] read_grant[NUM_BANKS],
    input logic [NUM_WB-1:0] merge_q,
    input bank_t merge_bank_q[NUM_WB],
    input logic [NUM_WB-1:0] wb_writes,

    // COLLECTOR UNITS
    input logic [NUM_CU-1:0] cu_load,
    input logic [NUM_CU-1:0] cu_move,
    input logic [NUM_CU-1:0] cu_valid,
    input logic [NUM_CU-1:0] cu_complete,
    input logic [NUM_OPS-1:0] cu_need[NUM_CU],
    input logic [NUM_OPS-1:0] cu_inflight[NUM_CU],
    input logic [NUM_OPS-1:0] cu_grant[NUM_CU],
    input opc_head_t cu_head[NUM_CU],
    input bank_t cu_bank[NUM_CU][NUM_OPS],

    // WRITEBACK AND RETIRE
    input logic       wb_valid    [NUM_WB],
    input logic       wb_ready    [NUM_WB],
    input logic       wb_last     [NUM_WB],
    input lwarp_id_t  wb_warp     [NUM_WB],
    input reg_t       wb_rd       [NUM_WB],
    input lane_mask_t wb_mask     [NUM_WB],
    input warp_data_t wb_data     [NUM_WB],
    input logic       retire_valid[NUM_WB],

    // PIPES
    input logic [NUM_PIPES-1:0] pipe_valid,
    input logic [NUM_PIPES-1:0] pipe_ready,
    input logic [NUM_PIPES-1:0] pipe_beat,
    input opc_head_t pipe_head[NUM_PIPES],
    input half_data_t pipe_a[NUM_PIPES],
    input half_data_t pipe_b[NUM_PIPES],
    input half_data_t pipe_c[NUM_PIPES],
    input logic [NUM_PIPES-1:0] stage_free,
    input warp_data_t mma_a,
    input warp_data_t mma_b,
    input warp_data_t mma_c,
    input logic issue_valid,
    input lwarp_id_t issue_warp,
    input pipe_e issue_pipe,
    input mem_seq_t issue_seq
);

  localparam int unsigned AGE_W = $clog2(COLLECT_BOUND + 1);

  localparam int unsigned NUM_SLOTS = NUM_CU * NUM_OPS;  // read requesters per bank

  // Turn bounds, one grant to each other requester
  localparam int unsigned MOVE_BOUND = NUM_CU - 1;  // moves into one staging register
  localparam int unsigned READ_BOUND = NUM_SLOTS - 1;  // reads of other rows of one bank
  localparam int unsigned MOVE_W = $clog2(MOVE_BOUND + 1);
  localparam int unsigned READ_W = $clog2(READ_BOUND + 1);

  // MEMORY ORDER
  // A memory instruction is behind while a unit or the issue register holds an older one of
  // its warp.
  logic [NUM_CU-1:0] mem_behind;

  always_comb begin
    for (int c = 0; c < NUM_CU; c++) begin
      mem_behind[c] = 1'b0;
      if (cu_valid[c] && (cu_head[c].instr.uop.pipe == PIPE_LSU)) begin
        for (int d = 0; d < NUM_CU; d++) begin
          if ((d != c) && cu_valid[d] && (cu_head[d].instr.uop.pipe == PIPE_LSU) &&
              (cu_head[d].instr.warp == cu_head[c].instr.warp) &&
              seq_older(cu_head[d].seq, cu_head[c].seq))
            mem_behind[c] = 1'b1;
        end
        if (issue_valid && (issue_pipe == PIPE_LSU) && (issue_warp == cu_head[c].instr.warp) &&
            seq_older(issue_seq, cu_head[c].seq))
          mem_behind[c] = 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NUM_CU; c++) begin : g_order
    a_memory_move_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cu_move[c] |-> !mem_behind[c]);
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // ONE ACCESS PER BANK
  logic [NUM_BANKS-1:0] bank_written;  // a writeback holds the bank in this cycle

  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_bank
    logic [NUM_WB-1:0] merge_here;
    for (genvar p = 0; p < NUM_WB; p++) begin : g_port
      assign merge_here[p] = merge_q[p] && merge_bank_q[p] == bank_t'(k);
    end

    assign bank_written[k] = write_grant[k] != '0 || merge_here != '0;

    a_one_access :
    assert property ($onehot0({write_grant[k], merge_here, read_grant[k]}));
  end

  // A merge holds its bank through the write
  for (genvar p = 0; p < NUM_WB; p++) begin : g_merge
    a_merge_writes :
    assert property (merge_q[p] |-> wb_valid[p] && wb_ready[p] && wb_writes[p]);

    a_merge_one_cycle :
    assert property (merge_q[p] |=> !merge_q[p]);
  end

  // OPERANDS
  for (genvar c = 0; c < NUM_CU; c++) begin : g_cu
    logic [AGE_W-1:0] age_q;

    a_issue_free :
    assert property (cu_load[c] |-> !cu_valid[c] || cu_move[c]);

    a_grant_needed :
    assert property ((cu_grant[c] & ~cu_need[c]) == '0);

    a_move_complete :
    assert property (cu_move[c] |-> cu_valid[c] && cu_need[c] == '0);

    a_pipe_known :
    assert property (cu_valid[c] |-> cu_head[c].instr.uop.pipe inside {PIPE_ALU, PIPE_FMA, PIPE_SFU,
                                                                  PIPE_LSU, PIPE_MMA});

    // Need and grant of the previous cycle
    logic [NUM_OPS-1:0] need_q;
    logic [NUM_OPS-1:0] grant_q;

    always_ff @(posedge clk_i) begin
      need_q  <= cu_need[c];
      grant_q <= cu_grant[c];
    end

    a_need_update :
    assert property (!cu_load[c] |=> cu_need[c] == (need_q & ~grant_q));

    a_inflight_exact :
    assert property (!cu_load[c] |=> cu_inflight[c] == grant_q);

    for (genvar o = 0; o < NUM_OPS; o++) begin : g_op
      a_need_kept :
      assert property (cu_need[c][o] && !cu_grant[c][o] && !cu_load[c] |=> cu_need[c][o]);

      a_grant_lands :
      assert property (cu_grant[c][o] && !cu_load[c] |=> cu_inflight[c][o] && !cu_need[c][o]);

      a_one_bank :
      assert property ($onehot0(
          {
            read_grant[0][c*NUM_OPS+o],
            read_grant[1][c*NUM_OPS+o],
            read_grant[2][c*NUM_OPS+o],
            read_grant[3][c*NUM_OPS+o]
          }
      ));
    end

    // A complete unit whose staging register is full waits for its pipe, which may hold its
    // input for as long as the unit behind it stalls (the LSU on full atomic slots). Those
    // cycles are not counted. Collection and every cycle with the staging register free are.
    logic stage_open;
    logic counted;

    always_comb begin
      stage_open = 1'b0;
      for (int q = 0; q < NUM_PIPES; q++) begin
        if (cu_head[c].instr.uop.pipe == pipe_e'(q)) stage_open = stage_free[q];
      end
    end

    assign counted = cu_valid[c] && (!cu_complete[c] || stage_open) && !mem_behind[c];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) age_q <= '0;
      else if (cu_load[c]) age_q <= '0;
      else if (cu_move[c]) age_q <= '0;
      else if (counted && age_q != AGE_W'(COLLECT_BOUND)) age_q <= age_q + 1'b1;
    end

    a_collected_in_time :
    assert property (age_q < AGE_W'(COLLECT_BOUND));

    // MOVES IN TURN
    logic              other_move;
    logic [MOVE_W-1:0] passed_q;  // moves of other units while complete

    always_comb begin
      other_move = 1'b0;
      for (int d = 0; d < NUM_CU; d++) begin
        if (d != c && cu_move[d] && cu_head[d].instr.uop.pipe == cu_head[c].instr.uop.pipe)
          other_move = 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !cu_complete[c] || cu_move[c] || mem_behind[c]) passed_q <= '0;
      else if (other_move && passed_q != MOVE_W'(MOVE_BOUND)) passed_q <= passed_q + 1'b1;
    end

    a_move_in_turn :
    assert property (cu_complete[c] && other_move && !cu_move[c] |->
                     passed_q < MOVE_W'(MOVE_BOUND));

    // READS IN TURN
    // A read of the operand's own row serves it, so any other read of its bank is another row.
    for (genvar o = 0; o < NUM_OPS; o++) begin : g_turn
      logic              other_read;
      logic [READ_W-1:0] read_past_q;  // reads of other rows while waiting

      assign other_read = cu_need[c][o] && !cu_grant[c][o] && read_grant[cu_bank[c][o]] != '0;

      always_ff @(posedge clk_i) begin
        if (!rst_ni || !cu_need[c][o]) read_past_q <= '0;
        else if (other_read && read_past_q != READ_W'(READ_BOUND))
          read_past_q <= read_past_q + 1'b1;
      end

      a_read_in_turn :
      assert property (other_read |-> read_past_q < READ_W'(READ_BOUND));
    end
  end

  // BANK TURN
  // Reference turn of every bank, moved by the picked slot only and not by the slots that the
  // same read serves.
  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_read_turn
    logic [NUM_SLOTS-1:0] want;
    logic [NUM_SLOTS-1:0] next;

    always_comb begin
      for (int c = 0; c < NUM_CU; c++) begin
        for (int o = 0; o < NUM_OPS; o++) begin
          want[c*NUM_OPS+o] = cu_need[c][o] && cu_bank[c][o] == bank_t'(k);
        end
      end
    end

    sct_turn_chk #(
        .WIDTH(NUM_SLOTS)
    ) u_turn (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .want_i (want),
        .grant_i(read_grant[k]),
        .next_o (next)
    );

    a_read_picks_turn :
    assert property (read_grant[k] != '0 |-> read_grant[k] == next);

    a_read_not_idle :
    assert property (want != '0 && !bank_written[k] |-> read_grant[k] != '0);
  end

  // STAGING TURN
  for (genvar q = 0; q < NUM_PIPES; q++) begin : g_move_turn
    logic [NUM_CU-1:0] want;
    logic [NUM_CU-1:0] moved;
    logic [NUM_CU-1:0] next;

    always_comb begin
      for (int c = 0; c < NUM_CU; c++) begin
        want[c]  = cu_complete[c] && cu_head[c].instr.uop.pipe == pipe_e'(q) && !mem_behind[c];
        moved[c] = cu_move[c] && cu_head[c].instr.uop.pipe == pipe_e'(q);
      end
    end

    sct_turn_chk #(
        .WIDTH(NUM_CU)
    ) u_turn (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .want_i (want),
        .grant_i(moved),
        .next_o (next)
    );

    a_move_picks_turn :
    assert property (moved != '0 |-> moved == next);

    a_move_not_idle :
    assert property (want != '0 && stage_free[q] |-> moved != '0);
  end

  // WRITEBACK HANDSHAKES
  for (genvar p = 0; p < NUM_WB; p++) begin : g_wb
    logic [$bits(lwarp_id_t)+$bits(reg_t)+$bits(lane_mask_t)+$bits(warp_data_t):0] fields;

    assign fields = {wb_warp[p], wb_rd[p], wb_mask[p], wb_data[p], wb_last[p]};

    a_ready_with_valid :
    assert property (wb_ready[p] |-> wb_valid[p]);

    // Wide vectors are compared against an explicit copy of the previous cycle, because
    // $stable on them failed spuriously in simulation.
    logic held_q;
    logic [$bits(fields)-1:0] fields_q;

    always_ff @(posedge clk_i) begin
      held_q   <= rst_ni && wb_valid[p] && !wb_ready[p];
      fields_q <= fields;
    end

    a_wb_held :
    assert property (held_q |-> wb_valid[p] && fields == fields_q);

    a_retire_once :
    assert property (retire_valid[p] |-> wb_valid[p] && wb_ready[p] && wb_last[p]);

    a_last_retires :
    assert property (wb_valid[p] && wb_ready[p] && wb_last[p] |-> retire_valid[p]);

    // The harness times a retirement by the take, so no bank write may follow it
    a_write_at_take :
    assert property (wb_writes[p] |-> wb_valid[p] && wb_ready[p]);
  end

  // PIPE HANDSHAKES
  for (genvar q = 0; q < NUM_PIPES; q++) begin : g_pipe
    opc_head_t head;
    logic [3*$bits(half_data_t):0] beat_data;

    assign head = pipe_head[q];
    assign beat_data = {pipe_beat[q], pipe_a[q], pipe_b[q], pipe_c[q]};

    logic held_q;
    opc_head_t head_q;
    logic [$bits(beat_data)-1:0] beat_data_q;

    always_ff @(posedge clk_i) begin
      held_q      <= rst_ni && pipe_valid[q] && !pipe_ready[q];
      head_q      <= head;
      beat_data_q <= beat_data;
    end

    a_pipe_held :
    assert property (held_q |-> pipe_valid[q] && head == head_q && beat_data == beat_data_q);

    logic first_q;

    always_ff @(posedge clk_i) first_q <= rst_ni && pipe_valid[q] && pipe_ready[q] && !pipe_beat[q];

    a_second_beat :
    assert property (first_q |-> pipe_valid[q] && pipe_beat[q] && head == head_q);
  end

  // MATRIX ROWS
  // The matrix pipe reads whole rows in both of its beats, so every lane must hold until the
  // transfer is taken.
  localparam int unsigned STAGE_MMA = 32'(PIPE_MMA);

  logic mma_held_q;
  logic [3*$bits(warp_data_t)-1:0] mma_rows;
  logic [3*$bits(warp_data_t)-1:0] mma_rows_q;

  assign mma_rows = {mma_a, mma_b, mma_c};

  always_ff @(posedge clk_i) begin
    mma_held_q <= rst_ni && pipe_valid[STAGE_MMA] && !pipe_ready[STAGE_MMA];
    mma_rows_q <= mma_rows;
  end

  a_mma_rows_held :
  assert property (mma_held_q |-> mma_rows == mma_rows_q);

  // COVER POINTS
  logic [NUM_CU-1:0] three_in_written_bank;

  for (genvar c = 0; c < NUM_CU; c++) begin : g_cover
    assign three_in_written_bank[c] = &cu_need[c] && cu_bank[c][1] == cu_bank[c][0] &&
        cu_bank[c][2] == cu_bank[c][0] && bank_written[cu_bank[c][0]];
  end

  c_three_sources_written_bank :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |three_in_written_bank);

  c_all_units_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &cu_valid);

  c_staging_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) &pipe_valid);

endmodule

bind sct_opc sct_opc_chk u_sct_opc_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .write_grant (write_grant),
    .read_grant  (read_grant),
    .merge_q     (merge_q),
    .merge_bank_q(merge_bank_q),
    .wb_writes   (wb_writes),
    .cu_load     (cu_load),
    .cu_move     (cu_move),
    .cu_valid    (cu_valid),
    .cu_complete (cu_complete),
    .cu_need     (cu_need),
    .cu_inflight (cu_inflight),
    .cu_grant    (cu_grant),
    .cu_head     (cu_head),
    .cu_bank     (cu_bank),
    .wb_valid    (wb_valid),
    .wb_ready    (wb_ready),
    .wb_last     (wb_last),
    .wb_warp     (wb_warp),
    .wb_rd       (wb_rd),
    .wb_mask     (wb_mask),
    .wb_data     (wb_data),
    .retire_valid(retire.valid),
    .pipe_valid  (pipe_valid),
    .pipe_ready  (pipe_ready),
    .pipe_beat   (pipe_beat),
    .pipe_head   (pipe_head),
    .pipe_a      (pipe_a),
    .pipe_b      (pipe_b),
    .pipe_c      (pipe_c),
    .stage_free  (stage_free),
    .mma_a       (to_mma.a),
    .mma_b       (to_mma.b),
    .mma_c       (to_mma.c),
    .issue_valid (issue.valid),
    .issue_warp  (issue.warp),
    .issue_pipe  (issue.uop.pipe),
    .issue_seq   (issue.seq)
);
