// Launch check, resource search and warp initialization of one CTA at a time.
module sct_dispatch_alloc
  import sct_cfg_pkg::*;
  import sct_pkg::*;
#(
    localparam int unsigned WARP_CNT_W = $clog2(NUM_WARPS + 1),
    localparam int unsigned SMEM_IDX_W = (SMEM_GRANULES > 1) ? $clog2(SMEM_GRANULES) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    launch_valid_i,
    input launch_t launch_i,
    input logic    gate_open_i,
    input logic    report_room_i,  // a reject report can be queued this cycle
    input logic    free_valid_i,

    input logic [NUM_CTA_SLOTS-1:0] cta_free_i,
    input logic [    NUM_WARPS-1:0] warp_free_i,
    input logic [SMEM_GRANULES-1:0] smem_free_i,
    input logic [ REG_GRANULES-1:0] gran_free_i[NUM_PARTITIONS],

    output logic reject_o,
    output logic invalid_o,
    output logic commit_o,

    output launch_t                     desc_o,
    output logic    [   WARP_CNT_W-1:0] desc_warps_o,
    output logic    [   CTA_SLOT_W-1:0] new_cta_o,
    output logic    [   SMEM_IDX_W-1:0] smem_base_o,
    output logic    [SMEM_GRANULES-1:0] smem_take_o,
    output logic    [    NUM_WARPS-1:0] take_warp_o,
    output logic    [ REG_GRANULES-1:0] take_gran_o [NUM_PARTITIONS],

    output logic                       init_valid_o,
    output warp_id_t                   init_slot_o,
    output logic       [NUM_WARPS-1:0] init_onehot_o,
    output logic       [          4:0] init_order_o,   // warp index within the CTA
    output logic                       init_last_o,
    output lane_mask_t                 init_mask_o,
    output logic       [GRANULE_W-1:0] init_base_o
);

  localparam int unsigned GRAN_CNT_W = 4;  // R / 8, 1 to 8
  localparam int unsigned SMEM_CNT_W = $clog2(SMEM_GRANULES + 1);
  localparam int unsigned THREAD_W = 11;

  typedef logic [CTA_SLOT_W-1:0] cta_slot_t;
  typedef logic [GRANULE_W-1:0] granule_t;
  typedef logic [WARP_CNT_W-1:0] warp_cnt_t;

  typedef enum logic [2:0] {
    LAUNCH_IDLE,
    LAUNCH_SMEM,
    LAUNCH_SMEM_PICK,
    LAUNCH_WARPS,
    LAUNCH_COMMIT,
    LAUNCH_INIT
  } launch_state_e;

  // LAUNCH CHECK
  logic launch_invalid;
  logic launch_no_fit;
  warp_cnt_t need_warps;
  logic [GRAN_CNT_W-1:0] need_grans;
  logic [SMEM_CNT_W-1:0] need_smem;
  logic [WARP_CNT_W-1:0] warps_per_part;
  logic [WARP_CNT_W+GRAN_CNT_W-1:0] grans_per_part;
  logic [17:0] smem_rounded;
  logic [THREAD_W:0] threads_rounded;

  assign launch_invalid = (launch_i.pc[1:0] != 2'b00) || (launch_i.threads == '0) ||
      (launch_i.threads > THREAD_W'(MAX_THREADS)) || (launch_i.regs[2:0] != 3'b000) ||
      (launch_i.regs < 7'd8) || (launch_i.regs > 7'(MAX_REGS)) ||
      (launch_i.smem_bytes > 17'(65536));

  assign threads_rounded = {1'b0, launch_i.threads} + (THREAD_W + 1)'(WARP_SIZE - 1);
  assign smem_rounded = {1'b0, launch_i.smem_bytes} + 18'(SMEM_GRANULE - 1);
  assign need_warps = WARP_CNT_W'(threads_rounded >> 5);
  assign need_grans = GRAN_CNT_W'(launch_i.regs >> 3);
  assign need_smem = SMEM_CNT_W'(smem_rounded >> 10);

  always_comb begin
    warps_per_part = need_warps;
    if (NUM_PARTITIONS > 1) warps_per_part = (need_warps + 1'b1) >> 1;
    grans_per_part = warps_per_part * need_grans;
  end

  // A CTA whose warps need more granules than one partition holds can never fit either.
  assign launch_no_fit = ((smem_rounded >> 10) > 18'(SMEM_GRANULES)) ||
      ((threads_rounded >> 5) > (THREAD_W + 1)'(NUM_WARPS)) ||
      (grans_per_part > (WARP_CNT_W + GRAN_CNT_W)'(REG_GRANULES));

  // HANDSHAKE
  launch_state_e state_q;
  logic retry_q;
  logic start;

  assign reject_o = (state_q == LAUNCH_IDLE) && launch_valid_i && gate_open_i &&
      (launch_invalid || launch_no_fit) && report_room_i;
  logic launch_fits;

  assign launch_fits = (state_q == LAUNCH_IDLE) && launch_valid_i && gate_open_i &&
      !launch_invalid && !launch_no_fit && retry_q;
  assign start = launch_fits && (|cta_free_i);
  assign commit_o = (state_q == LAUNCH_COMMIT) && gate_open_i;
  assign invalid_o = launch_invalid;

  // first free CTA slot
  cta_slot_t cta_pick;

  always_comb begin
    cta_pick = '0;
    for (int c = NUM_CTA_SLOTS - 1; c >= 0; c--) begin
      if (cta_free_i[c]) cta_pick = cta_slot_t'(c);
    end
  end

  // partition with fewer resident warps
  logic [PART_W-1:0] start_part;

  if (NUM_PARTITIONS > 1) begin : g_two_parts
    logic [LWARP_W:0] busy_count[2];

    always_comb begin
      for (int p = 0; p < 2; p++) begin
        busy_count[p] = '0;
        for (int l = 0; l < WARPS_PER_PARTITION; l++) begin
          busy_count[p] += (LWARP_W + 1)'(!warp_free_i[l*2+p]);
        end
      end
      start_part = PART_W'(busy_count[1] < busy_count[0]);
    end
  end else begin : g_one_part
    assign start_part = '0;
  end

  // ATTEMPT STATE
  launch_t desc_q;
  warp_cnt_t desc_warps_q;
  logic [SMEM_CNT_W-1:0] desc_smem_q;
  logic [PART_W-1:0] start_part_q;
  cta_slot_t new_cta_q;
  logic [SMEM_GRANULES-1:0] smem_ok_q;
  logic [SMEM_IDX_W-1:0] smem_base_q;
  logic [SMEM_GRANULES-1:0] smem_take_q;
  warp_cnt_t step_q;  // warp being placed or initialized
  warp_id_t list_slot_q[NUM_WARPS];
  granule_t list_base_q[NUM_WARPS];
  logic [NUM_WARPS-1:0] work_warp_free_q;
  logic [REG_GRANULES-1:0] work_gran_free_q[NUM_PARTITIONS];
  logic [NUM_WARPS-1:0] take_warp_q;
  logic [REG_GRANULES-1:0] take_gran_q[NUM_PARTITIONS];

  // SHARED-MEMORY FIRST FIT
  logic [SMEM_GRANULES-1:0] smem_ok;
  logic [SMEM_IDX_W-1:0] smem_first;
  logic [SMEM_GRANULES-1:0] smem_take;

  localparam int unsigned SMEM_LEVELS = $clog2(SMEM_GRANULES + 1);

  logic [  SMEM_LEVELS-1:0] smem_level;
  logic [SMEM_GRANULES-1:0] smem_shift;

  sct_dispatch_fit_sel #(
      .MAX_LEN(SMEM_GRANULES)
  ) u_smem_sel (
      .len_i  (desc_smem_q),
      .level_o(smem_level),
      .shift_o(smem_shift)
  );

  sct_dispatch_fit #(
      .N      (SMEM_GRANULES),
      .MAX_LEN(SMEM_GRANULES)
  ) u_smem_fit (
      .free_i (smem_free_i),
      .level_i(smem_level),
      .shift_i(smem_shift),
      .ok_o   (smem_ok)
  );

  always_comb begin
    smem_first = '0;
    for (int g = SMEM_GRANULES - 1; g >= 0; g--) begin
      if (smem_ok_q[g]) smem_first = SMEM_IDX_W'(g);
    end
    smem_take = '0;
    for (int g = 0; g < SMEM_GRANULES; g++) begin
      smem_take[g] = (g >= int'(smem_first)) && (g < int'(smem_first) + int'(desc_smem_q));
    end
  end

  // WARP PLACEMENT
  // Slot and register granules of the warp being placed, searched in both partitions.
  logic [PART_W-1:0] step_part;
  logic [REG_GRANULES-1:0] gran_ok[NUM_PARTITIONS];
  logic [NUM_PARTITIONS-1:0] slot_ok;
  logic [NUM_PARTITIONS-1:0] gran_found;
  lwarp_id_t place_local[NUM_PARTITIONS];
  granule_t place_base[NUM_PARTITIONS];
  logic [REG_GRANULES-1:0] place_first[NUM_PARTITIONS];  // place_base decoded
  logic [REG_GRANULES-1:0] place_grans[NUM_PARTITIONS];
  // The length of the warp's granule run, decoded at the start of the attempt, so that the
  // decode stays off the path from the free map back into it.
  localparam int unsigned GRAN_MAX = 8;
  localparam int unsigned GRAN_LEVELS = $clog2(GRAN_MAX + 1);

  logic [GRAN_LEVELS-1:0] gran_level;
  logic [   GRAN_MAX-1:0] gran_shift;
  logic [GRAN_LEVELS-1:0] gran_level_q;
  logic [   GRAN_MAX-1:0] gran_shift_q;
  logic [   GRAN_MAX-1:0] gran_span_q;  // the length as a thermometer

  sct_dispatch_fit_sel #(
      .MAX_LEN(GRAN_MAX)
  ) u_gran_sel (
      .len_i  (need_grans),
      .level_o(gran_level),
      .shift_o(gran_shift)
  );

  assign step_part = (NUM_PARTITIONS > 1) ? PART_W'(start_part_q ^ step_q[0]) : '0;

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_place
    sct_dispatch_fit #(
        .N      (REG_GRANULES),
        .MAX_LEN(GRAN_MAX)
    ) u_gran_fit (
        .free_i (work_gran_free_q[p]),
        .level_i(gran_level_q),
        .shift_i(gran_shift_q),
        .ok_o   (gran_ok[p])
    );

    always_comb begin
      logic slot_found;
      slot_found = 1'b0;
      place_local[p] = '0;
      for (int l = WARPS_PER_PARTITION - 1; l >= 0; l--) begin
        if (work_warp_free_q[l*NUM_PARTITIONS+p]) begin
          place_local[p] = lwarp_id_t'(l);
          slot_found = 1'b1;
        end
      end
      place_base[p] = '0;
      for (int g = REG_GRANULES - 1; g >= 0; g--) begin
        if (gran_ok[p][g]) place_base[p] = granule_t'(g);
      end
      slot_ok[p] = slot_found;
      gran_found[p] = |gran_ok[p];
    end

    // The granules are marked from the first fit, decoded apart from place_base, so that the
    // encode and the range compare stay off the path back into the free map.
    always_comb begin
      for (int g = 0; g < REG_GRANULES; g++) begin
        place_first[p][g] = gran_ok[p][g] && ((gran_ok[p] & ((REG_GRANULES'(1) << g) - 1'b1)) == '0);
      end
      for (int g = 0; g < REG_GRANULES; g++) begin
        place_grans[p][g] = 1'b0;
        for (int k = 0; k <= g && k < GRAN_MAX; k++) begin
          if (gran_span_q[k] && place_first[p][g-k]) place_grans[p][g] = 1'b1;
        end
      end
    end
  end

  // Select the step's partition by compare, so that the Small build never indexes past its one
  // partition.
  logic step_slot_ok;
  logic step_gran_ok;
  logic step_found;
  lwarp_id_t step_local;
  granule_t step_base;
  warp_id_t place_slot;

  always_comb begin
    step_slot_ok = 1'b0;
    step_gran_ok = 1'b0;
    step_local = '0;
    step_base = '0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (step_part == PART_W'(p)) begin
        step_slot_ok = slot_ok[p];
        step_gran_ok = gran_found[p];
        step_local = place_local[p];
        step_base = place_base[p];
      end
    end
  end

  assign step_found = step_slot_ok && step_gran_ok;
  assign place_slot = global_of(int'(step_part), step_local);

  // SEARCH OUTCOME
  logic smem_short;  // no run of free shared-memory granules
  logic slot_short;  // no free warp slot in the step's partition
  logic gran_short;  // a slot, but no run of free register granules

  assign smem_short = (state_q == LAUNCH_SMEM_PICK) && (desc_smem_q != '0) && (smem_ok_q == '0);
  assign slot_short = (state_q == LAUNCH_WARPS) && !step_slot_ok;
  assign gran_short = (state_q == LAUNCH_WARPS) && step_slot_ok && !step_gran_ok;

  // SEQUENCER
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= LAUNCH_IDLE;
      step_q  <= '0;
      retry_q <= 1'b1;
    end else begin
      // a closed gate at commit retries at once; a failed search waits for a free
      if (free_valid_i || reject_o || commit_o || (state_q == LAUNCH_COMMIT && !commit_o)) begin
        retry_q <= 1'b1;
      end else if (start) begin
        retry_q <= 1'b0;
      end

      unique case (state_q)
        LAUNCH_IDLE: if (start) state_q <= LAUNCH_SMEM;
        LAUNCH_SMEM: state_q <= LAUNCH_SMEM_PICK;
        LAUNCH_SMEM_PICK: begin
          step_q <= '0;
          if (smem_short) state_q <= LAUNCH_IDLE;
          else state_q <= LAUNCH_WARPS;
        end
        LAUNCH_WARPS: begin
          if (slot_short || gran_short) begin
            state_q <= LAUNCH_IDLE;
          end else if (step_q + 1'b1 == desc_warps_q) begin
            state_q <= LAUNCH_COMMIT;
          end
          step_q <= step_q + 1'b1;
        end
        LAUNCH_COMMIT: begin
          step_q <= '0;
          if (commit_o) state_q <= LAUNCH_INIT;
          else state_q <= LAUNCH_IDLE;
        end
        LAUNCH_INIT: begin
          step_q <= step_q + 1'b1;
          if (step_q + 1'b1 == desc_warps_q) state_q <= LAUNCH_IDLE;
        end
        default: state_q <= LAUNCH_IDLE;
      endcase
    end
  end

  // attempt data
  always_ff @(posedge clk_i) begin
    if (start) begin
      desc_q <= launch_i;
      desc_warps_q <= need_warps;
      gran_level_q <= gran_level;
      gran_shift_q <= gran_shift;
      for (int k = 0; k < GRAN_MAX; k++) gran_span_q[k] <= k < int'(need_grans);
      desc_smem_q <= need_smem;
      start_part_q <= start_part;
      new_cta_q <= cta_pick;
      work_warp_free_q <= warp_free_i;
      work_gran_free_q <= gran_free_i;
      take_warp_q <= '0;
      for (int p = 0; p < NUM_PARTITIONS; p++) take_gran_q[p] <= '0;
    end
    if (state_q == LAUNCH_SMEM) smem_ok_q <= smem_ok;
    if (state_q == LAUNCH_SMEM_PICK) begin
      smem_base_q <= smem_first;
      smem_take_q <= (desc_smem_q == '0) ? '0 : smem_take;
    end
    if (state_q == LAUNCH_WARPS && step_found) begin
      list_slot_q[step_q[WARP_W-1:0]] <= place_slot;
      list_base_q[step_q[WARP_W-1:0]] <= step_base;
      work_warp_free_q[place_slot] <= 1'b0;
      take_warp_q[place_slot] <= 1'b1;
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        if (step_part == PART_W'(p)) begin
          work_gran_free_q[p] <= work_gran_free_q[p] & ~place_grans[p];
          take_gran_q[p] <= take_gran_q[p] | place_grans[p];
        end
      end
    end
  end

  // WARP INIT
  // The init fields leave from registers, loaded with the next step's slot, base and mask a cycle
  // ahead, because they fan out to every unit that keeps warp state and the schedulers use them
  // in their issue cycle.
  logic init_next;  // an init step follows in the next cycle
  warp_cnt_t init_next_step;
  logic init_next_last;
  warp_id_t init_next_slot;
  logic init_valid_q;
  warp_id_t init_slot_q;
  logic [NUM_WARPS-1:0] init_onehot_q;
  logic init_last_q;
  lane_mask_t init_mask_q;
  granule_t init_base_q;

  assign init_next = commit_o || ((state_q == LAUNCH_INIT) && (step_q + 1'b1 != desc_warps_q));
  assign init_next_step = (state_q == LAUNCH_INIT) ? step_q + 1'b1 : '0;
  assign init_next_last = (init_next_step + 1'b1 == desc_warps_q);
  assign init_next_slot = list_slot_q[init_next_step[WARP_W-1:0]];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      init_valid_q  <= 1'b0;
      init_onehot_q <= '0;
    end else begin
      init_valid_q  <= init_next;
      init_onehot_q <= init_next ? (NUM_WARPS'(1) << init_next_slot) : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_next) begin
      init_slot_q <= init_next_slot;
      init_last_q <= init_next_last;
      init_base_q <= list_base_q[init_next_step[WARP_W-1:0]];
      init_mask_q <= '1;
      if (init_next_last && desc_q.threads[4:0] != '0) begin
        init_mask_q <= (lane_mask_t'(1) << desc_q.threads[4:0]) - 1'b1;
      end
    end
  end

  assign init_valid_o = init_valid_q;
  assign init_slot_o = init_slot_q;
  assign init_onehot_o = init_onehot_q;
  assign init_order_o = 5'(step_q);
  assign init_last_o = init_last_q;
  assign init_mask_o = init_mask_q;
  assign init_base_o = init_base_q;

  assign desc_o = desc_q;
  assign desc_warps_o = desc_warps_q;
  assign new_cta_o = new_cta_q;
  assign smem_base_o = smem_base_q;
  assign smem_take_o = smem_take_q;
  assign take_warp_o = take_warp_q;
  assign take_gran_o = take_gran_q;

endmodule
