// Single-port RAM with one-cycle read latency, mapped to PDK macros above 4 Kbit or on request.
module sct_ram_sp #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 256,
    parameter  bit          MACRO  = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              ce_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  localparam int unsigned BITS = DEPTH * WIDTH;
  localparam int unsigned FLOP_LIMIT = 4096;

  // MACRO SHAPE
  localparam bit WIDE = (WIDTH % 256) == 0;
  localparam int unsigned MACRO_W = WIDE ? 256 : 32;
  localparam int unsigned MACRO_D = (WIDE && (DEPTH % 256) != 0) ? 64 : 256;
  localparam int unsigned MACRO_A = $clog2(MACRO_D);
  localparam int unsigned COLS = WIDTH / MACRO_W;
  localparam int unsigned ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;

  if (BITS <= FLOP_LIMIT && !MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    // Contents are never reset; readers must not depend on them before a write.
    always_ff @(posedge clk_i) begin
      if (ce_i && we_i) mem_q[addr_i] <= wdata_i;
    end

    always_ff @(posedge clk_i) begin
      if (ce_i && !we_i) rdata_o <= mem_q[addr_i];
    end
  end else begin : g_macros
    logic [WIDTH-1:0] row_rdata [ROWS];
    logic [ ROWS-1:0] row_sel;
    logic [ ROWS-1:0] row_sel_q;

    // A shallow array takes the low rows of one macro row.
    if ((WIDTH % MACRO_W) != 0 || (DEPTH > MACRO_D && (DEPTH % MACRO_D) != 0)) begin : g_bad_shape
      $fatal(1, "sct_ram_sp: no macro tiling for %0d x %0d", DEPTH, WIDTH);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      if (ROWS > 1) begin : g_sel
        assign row_sel[r] = (addr_i[ADDR_W-1:MACRO_A] == (ADDR_W - MACRO_A)'(r));
      end else begin : g_one
        assign row_sel[r] = 1'b1;
      end

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_W-1:0] macro_rdata;
        logic [MACRO_A-1:0] macro_addr;

        assign macro_addr = MACRO_A'(addr_i);

        if (MACRO_W == 256 && MACRO_D == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (ce_i & row_sel[r]),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_i[c*MACRO_W+:MACRO_W]),
              .rd_out (macro_rdata)
          );
        end else if (MACRO_W == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (ce_i & row_sel[r]),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_i[c*MACRO_W+:MACRO_W]),
              .rd_out (macro_rdata)
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (ce_i & row_sel[r]),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_i[c*MACRO_W+:MACRO_W]),
              .rd_out (macro_rdata)
          );
        end

        assign row_rdata[r][c*MACRO_W+:MACRO_W] = macro_rdata;
      end
    end

    always_ff @(posedge clk_i) begin
      if (ce_i && !we_i) row_sel_q <= row_sel;
    end

    always_comb begin
      rdata_o = '0;
      for (int r = 0; r < ROWS; r++) begin
        if (row_sel_q[r]) rdata_o = row_rdata[r];
      end
    end
  end

endmodule
