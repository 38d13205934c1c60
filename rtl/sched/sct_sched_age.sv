// Age order of a set of slots, with the oldest requester picked each cycle.
module sct_sched_age #(
    parameter  int unsigned SLOTS  = 16,
    localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         young_valid_i,  // slot becomes the youngest
    input  logic [SLOT_W-1:0]            young_slot_i,
    input  logic [ SLOTS-1:0]            request_i,
    output logic [ SLOTS-1:0]            grant_o,
    output logic [ SLOTS-1:0][SLOTS-1:0] older_o         // older_o[i][j]: slot j is older than i
);

  logic [SLOTS-1:0][SLOTS-1:0] older_q;

  // ORDER UPDATE
  // Reset orders the slots by index, so the matrix is a total order from the first cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int i = 0; i < SLOTS; i++) begin
        for (int j = 0; j < SLOTS; j++) begin
          older_q[i][j] <= (j < i);
        end
      end
    end else if (young_valid_i) begin
      for (int i = 0; i < SLOTS; i++) begin
        if (SLOT_W'(i) == young_slot_i) begin
          for (int j = 0; j < SLOTS; j++) begin
            older_q[i][j] <= (SLOT_W'(j) != young_slot_i);
          end
        end else begin
          older_q[i][young_slot_i] <= 1'b0;
        end
      end
    end
  end

  // OLDEST REQUESTER
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      grant_o[i] = request_i[i] && !(|(request_i & older_q[i]));
    end
  end

  assign older_o = older_q;

endmodule
