// Warp-wide results of the integer pipe, formed once both beats are joined.
module sct_alu_warp
  import sct_cfg_pkg::*;
  import sct_pkg::*;
  import sct_alu_pkg::*;
(
    input  alu_func_e         func_i,
    input  lane_mask_t        mask_i,
    input  logic       [16:0] imm_i,
    input  logic              use_imm_i,
    input  reg_t              rs1_i,
    input  logic       [ 7:0] fcsr_i,
    input  alu_warp_t         lanes_i,
    output warp_data_t        data_o,
    output lane_mask_t        taken_o,
    output lane_mask_t        misaligned_o,
    output logic              fcsr_we_o,
    output logic       [ 7:0] fcsr_o
);

  lane_mask_t       nonzero;
  lane_mask_t       same;
  word_t            first;
  logic       [7:0] csr_src;
  logic       [7:0] csr_new;
  logic       [7:0] old;
  logic       [4:0] zimm;
  logic             vote_all;
  logic             vote_any;
  logic             vote_uni;

  assign zimm = imm_i[16:12];
  assign old  = csr_old(imm_i[11:0], fcsr_i);

  // VOTES
  // The lowest active lane is the reference of vote.uni.
  always_comb begin
    first = '0;
    for (int i = WARP_SIZE - 1; i >= 0; i--) begin
      if (mask_i[i]) first = lanes_i[i].a;
    end
  end

  for (genvar i = 0; i < WARP_SIZE; i++) begin : g_vote
    assign nonzero[i] = lanes_i[i].a != '0;
    assign same[i]    = lanes_i[i].a == first;
  end

  assign vote_all = (nonzero & mask_i) == mask_i;
  assign vote_any = (nonzero & mask_i) != '0;
  assign vote_uni = (same & mask_i) == mask_i;

  // CSR WRITE
  // The highest active lane supplies the operand.
  always_comb begin
    csr_src = use_imm_i ? 8'(zimm) : '0;
    for (int i = 0; i < WARP_SIZE; i++) begin
      if (mask_i[i] && !use_imm_i) csr_src = lanes_i[i].a[7:0];
    end
    case (func_i)
      ALU_CSRRS: csr_new = old | csr_src;
      ALU_CSRRC: csr_new = old & ~csr_src;
      default:   csr_new = csr_src;
    endcase
    case (imm_i[11:0])
      CSR_FFLAGS: fcsr_o = {fcsr_i[7:5], csr_new[4:0]};
      CSR_FRM:    fcsr_o = {csr_new[2:0], fcsr_i[4:0]};
      default:    fcsr_o = csr_new;
    endcase
  end

  // csrrs and csrrc with x0 or a zero immediate leave fcsr alone.
  always_comb begin
    fcsr_we_o = 1'b0;
    if (func_i == ALU_CSRRW) fcsr_we_o = 1'b1;
    else if (is_csr(func_i)) fcsr_we_o = use_imm_i ? zimm != '0 : (rs1_i.num != '0 || rs1_i.fp);
  end

  // SHUFFLES AND RESULTS
  for (genvar i = 0; i < WARP_SIZE; i++) begin : g_lane
    localparam logic [4:0] LANE = 5'(i);

    word_t       delta;
    logic  [5:0] up;
    logic  [5:0] down;
    logic        short_delta;
    logic  [4:0] source;
    logic        inside_warp;

    assign delta = lanes_i[i].b;
    assign up    = {1'b0, LANE} - {1'b0, delta[4:0]};
    assign down  = {1'b0, LANE} + {1'b0, delta[4:0]};
    assign short_delta = delta[31:5] == '0;

    always_comb begin
      case (func_i)
        ALU_SHFL_UP: begin
          source = up[4:0];
          inside_warp = short_delta && !up[5];
        end
        ALU_SHFL_DN: begin
          source = down[4:0];
          inside_warp = short_delta && !down[5];
        end
        ALU_SHFL_XOR: begin
          source = LANE ^ delta[4:0];
          inside_warp = short_delta;
        end
        default: begin
          source = delta[4:0];
          inside_warp = short_delta;
        end
      endcase
    end

    always_comb begin
      case (func_i)
        ALU_VOTE_ALL: data_o[i] = word_t'(vote_all);
        ALU_VOTE_ANY: data_o[i] = word_t'(vote_any);
        ALU_VOTE_UNI: data_o[i] = word_t'(vote_uni);
        ALU_BALLOT: data_o[i] = nonzero & mask_i;
        ALU_SHFL_IDX, ALU_SHFL_UP, ALU_SHFL_DN, ALU_SHFL_XOR:
        data_o[i] = (inside_warp && mask_i[source]) ? lanes_i[source].a : lanes_i[i].a;
        default: data_o[i] = lanes_i[i].res;
      endcase
    end

    // Branch outcome
    always_comb begin
      if (is_branch(func_i)) taken_o[i] = lanes_i[i].taken && mask_i[i];
      else if (is_jump(func_i)) taken_o[i] = mask_i[i];
      else taken_o[i] = 1'b0;
    end

    assign misaligned_o[i] = taken_o[i] && lanes_i[i].res[1:0] != 2'b00;
  end

endmodule
