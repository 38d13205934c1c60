// Instruction decoder for RV32IMAF, the SIMT extension and packed FP16 and BF16.
module sct_fetch_decode
  import sct_cfg_pkg::*;
  import sct_pkg::*;
(
    input  word_t       inst_i,
    input  logic  [5:0] reg_limit_i,  // R / 2, the first register number out of range
    output uop_t        uop_o
);

  // MAJOR OPCODES
  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_CUSTOM0 = 7'b0001011;
  localparam logic [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_AUIPC = 7'b0010111;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPC_CUSTOM1 = 7'b0101011;
  localparam logic [6:0] OPC_AMO = 7'b0101111;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_MADD = 7'b1000011;
  localparam logic [6:0] OPC_MSUB = 7'b1000111;
  localparam logic [6:0] OPC_NMSUB = 7'b1001011;
  localparam logic [6:0] OPC_NMADD = 7'b1001111;
  localparam logic [6:0] OPC_OP_FP = 7'b1010011;
  localparam logic [6:0] OPC_CUSTOM2 = 7'b1011011;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;
  localparam logic [6:0] OPC_CUSTOM3 = 7'b1111011;

  localparam word_t INSN_ECALL = 32'h0000_0073;
  localparam word_t INSN_EBREAK = 32'h0010_0073;

  // FIELDS
  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [6:0] funct7;
  logic [4:0] funct5;
  logic [4:0] rd_num;
  logic [4:0] rs1_num;
  logic [4:0] rs2_num;
  logic [4:0] rs3_num;
  logic [11:0] imm12;
  word_t imm_i;
  word_t imm_s;
  word_t imm_b;
  word_t imm_u;
  word_t imm_j;

  assign opcode  = inst_i[6:0];
  assign funct3  = inst_i[14:12];
  assign funct7  = inst_i[31:25];
  assign funct5  = inst_i[31:27];
  assign rd_num  = inst_i[11:7];
  assign rs1_num = inst_i[19:15];
  assign rs2_num = inst_i[24:20];
  assign rs3_num = inst_i[31:27];
  assign imm12   = inst_i[31:20];

  assign imm_i   = {{20{inst_i[31]}}, inst_i[31:20]};
  assign imm_s   = {{20{inst_i[31]}}, inst_i[31:25], inst_i[11:7]};
  assign imm_b   = {{19{inst_i[31]}}, inst_i[31], inst_i[7], inst_i[30:25], inst_i[11:8], 1'b0};
  assign imm_u   = {inst_i[31:12], 12'b0};
  assign imm_j   = {{11{inst_i[31]}}, inst_i[31], inst_i[19:12], inst_i[20], inst_i[30:21], 1'b0};

  logic rm_bad;
  assign rm_bad = (funct3 == 3'd5) || (funct3 == 3'd6);

  // DECODE
  uop_t dec;
  logic illegal;

  always_comb begin
    dec = '0;
    illegal = 1'b0;

    unique case (opcode)
      OPC_LUI, OPC_AUIPC: begin
        dec.func = (opcode == OPC_LUI) ? 6'(ALU_LUI) : 6'(ALU_AUIPC);
        dec.rd.num = rd_num;
        dec.rd_we = 1'b1;
        dec.imm = imm_u;
        dec.use_imm = 1'b1;
      end

      OPC_JAL: begin
        dec.func = 6'(ALU_JAL);
        dec.rd.num = rd_num;
        dec.rd_we = 1'b1;
        dec.imm = imm_j;
        dec.ctrl = 1'b1;
      end

      OPC_JALR: begin
        dec.func = 6'(ALU_JALR);
        dec.rd.num = rd_num;
        dec.rd_we = 1'b1;
        dec.rs1.num = rs1_num;
        dec.rs1_re = 1'b1;
        dec.imm = imm_i;
        dec.use_imm = 1'b1;
        dec.ctrl = 1'b1;
        illegal = (funct3 != 3'b000);
      end

      OPC_BRANCH: begin
        dec.rs1.num = rs1_num;
        dec.rs1_re = 1'b1;
        dec.rs2.num = rs2_num;
        dec.rs2_re = 1'b1;
        dec.imm = imm_b;
        dec.ctrl = 1'b1;
        unique case (funct3)
          3'b000:  dec.func = 6'(ALU_BEQ);
          3'b001:  dec.func = 6'(ALU_BNE);
          3'b100:  dec.func = 6'(ALU_BLT);
          3'b101:  dec.func = 6'(ALU_BGE);
          3'b110:  dec.func = 6'(ALU_BLTU);
          3'b111:  dec.func = 6'(ALU_BGEU);
          default: illegal = 1'b1;
        endcase
      end

      OPC_OP_IMM: begin
        dec.rd.num = rd_num;
        dec.rd_we = 1'b1;
        dec.rs1.num = rs1_num;
        dec.rs1_re = 1'b1;
        dec.imm = imm_i;
        dec.use_imm = 1'b1;
        unique case (funct3)
          3'b000: dec.func = 6'(ALU_ADD);
          3'b010: dec.func = 6'(ALU_SLT);
          3'b011: dec.func = 6'(ALU_SLTU);
          3'b100: dec.func = 6'(ALU_XOR);
          3'b110: dec.func = 6'(ALU_OR);
          3'b111: dec.func = 6'(ALU_AND);
          3'b001: begin
            dec.func = 6'(ALU_SLL);
            illegal  = (funct7 != 7'b0000000);
          end
          default: begin
            dec.func = (funct7[5]) ? 6'(ALU_SRA) : 6'(ALU_SRL);
            illegal  = (funct7 != 7'b0000000) && (funct7 != 7'b0100000);
          end
        endcase
      end

      OPC_OP: begin
        dec.rd.num  = rd_num;
        dec.rd_we   = 1'b1;
        dec.rs1.num = rs1_num;
        dec.rs1_re  = 1'b1;
        dec.rs2.num = rs2_num;
        dec.rs2_re  = 1'b1;
        unique case (funct7)
          7'b0000000: begin
            unique case (funct3)
              3'b000:  dec.func = 6'(ALU_ADD);
              3'b001:  dec.func = 6'(ALU_SLL);
              3'b010:  dec.func = 6'(ALU_SLT);
              3'b011:  dec.func = 6'(ALU_SLTU);
              3'b100:  dec.func = 6'(ALU_XOR);
              3'b101:  dec.func = 6'(ALU_SRL);
              3'b110:  dec.func = 6'(ALU_OR);
              default: dec.func = 6'(ALU_AND);
            endcase
          end
          7'b0100000: begin
            unique case (funct3)
              3'b000:  dec.func = 6'(ALU_SUB);
              3'b101:  dec.func = 6'(ALU_SRA);
              default: illegal = 1'b1;
            endcase
          end
          7'b0000001: dec.func = 6'(int'(ALU_MUL) + int'(funct3));
          default: illegal = 1'b1;
        endcase
      end

      OPC_LOAD, OPC_LOAD_FP, OPC_CUSTOM1: begin
        dec.pipe = PIPE_LSU;
        dec.rd.fp = (opcode == OPC_LOAD_FP);
        dec.rd.num = rd_num;
        dec.rd_we = 1'b1;
        dec.rs1.num = rs1_num;
        dec.rs1_re = 1'b1;
        dec.imm = imm_i;
        dec.use_imm = 1'b1;
        dec.mem.kind = MEM_LOAD;
        dec.mem.shared = (opcode == OPC_CUSTOM1);
        dec.mem.size = mem_size_e'(funct3[1:0]);
        dec.mem.sign_ext = !funct3[2];
        if (opcode == OPC_LOAD_FP) illegal = (funct3 != 3'b010);
        else illegal = (funct3[1:0] == 2'b11) || (funct3 == 3'b110);
      end

      OPC_STORE, OPC_STORE_FP: begin
        dec.pipe = PIPE_LSU;
        dec.rs1.num = rs1_num;
        dec.rs1_re = 1'b1;
        dec.rs2.fp = (opcode == OPC_STORE_FP);
        dec.rs2.num = rs2_num;
        dec.rs2_re = 1'b1;
        dec.imm = imm_s;
        dec.mem.kind = MEM_STORE;
        dec.mem.size = mem_size_e'(funct3[1:0]);
        if (opcode == OPC_STORE_FP) illegal = (funct3 != 3'b010);
        else illegal = (funct3[2] != 1'b0) || (funct3[1:0] == 2'b11);
      end

      OPC_CUSTOM2: begin
        dec.pipe = PIPE_LSU;
        dec.mem.shared = 1'b1;
        dec.rs1.num = rs1_num;
        dec.rs1_re = 1'b1;
        dec.rs2.num = rs2_num;
        dec.rs2_re = 1'b1;
        if (funct3 == 3'b011) begin
          dec.rd.num = rd_num;
          dec.rd_we = 1'b1;
          dec.mem.kind = MEM_AMO;
          dec.mem.size = SIZE_WORD;
          unique case (funct5)
            5'b00000: dec.mem.amo = AMO_ADD;
            5'b00001: dec.mem.amo = AMO_SWAP;
            5'b00100: dec.mem.amo = AMO_XOR;
            5'b01100: dec.mem.amo = AMO_AND;
            5'b01000: dec.mem.amo = AMO_OR;
            5'b10000: dec.mem.amo = AMO_MIN;
            5'b10100: dec.mem.amo = AMO_MAX;
            5'b11000: dec.mem.amo = AMO_MINU;
            5'b11100: dec.mem.amo = AMO_MAXU;
            default:  illegal = 1'b1;
          endcase
        end else begin
          dec.imm = imm_s;
          dec.mem.kind = MEM_STORE;
          dec.mem.size = mem_size_e'(funct3[1:0]);
          illegal = (funct3[2] != 1'b0) || (funct3[1:0] == 2'b11);
        end
      end

      OPC_AMO: begin
        dec.pipe = PIPE_LSU;
        dec.rd.num = rd_num;
        dec.rd_we = 1'b1;
        dec.rs1.num = rs1_num;
        dec.rs1_re = 1'b1;
        dec.rs2.num = rs2_num;
        dec.rs2_re = 1'b1;
        dec.mem.kind = MEM_AMO;
        dec.mem.size = SIZE_WORD;
        dec.mem.aq = inst_i[26];
        dec.mem.rl = inst_i[25];
        illegal = (funct3 != 3'b010);
        unique case (funct5)
          5'b00010: begin
            dec.mem.kind = MEM_LR;
            dec.mem.amo = AMO_LR;
            dec.rs2 = '0;
            dec.rs2_re = 1'b0;
            if (rs2_num != 5'd0) illegal = 1'b1;
          end
          5'b00011: begin
            dec.mem.kind = MEM_SC;
            dec.mem.amo  = AMO_SC;
          end
          5'b00000: dec.mem.amo = AMO_ADD;
          5'b00001: dec.mem.amo = AMO_SWAP;
          5'b00100: dec.mem.amo = AMO_XOR;
          5'b01100: dec.mem.amo = AMO_AND;
          5'b01000: dec.mem.amo = AMO_OR;
          5'b10000: dec.mem.amo = AMO_MIN;
          5'b10100: dec.mem.amo = AMO_MAX;
          5'b11000: dec.mem.amo = AMO_MINU;
          5'b11100: dec.mem.amo = AMO_MAXU;
          default:  illegal = 1'b1;
        endcase
      end

      OPC_MISC_MEM: begin
        // FENCE ignores its fm, pred, succ, rd and rs1 fields.
        dec.pipe = PIPE_LSU;
        dec.mem.kind = MEM_FENCE;
        dec.serial = 1'b1;
        illegal = (funct3 != 3'b000);
      end

      OPC_SYSTEM: begin
        dec.rd.num = rd_num;
        dec.rd_we = 1'b1;
        dec.imm = {15'b0, rs1_num, imm12};
        dec.serial = 1'b1;
        dec.use_imm = funct3[2];
        if (!funct3[2]) begin
          dec.rs1.num = rs1_num;
          dec.rs1_re  = 1'b1;
        end
        unique case (funct3[1:0])
          2'b01:   dec.func = 6'(ALU_CSRRW);
          2'b10:   dec.func = 6'(ALU_CSRRS);
          2'b11:   dec.func = 6'(ALU_CSRRC);
          default: illegal = 1'b1;
        endcase
        if ((imm12 != CSR_FFLAGS) && (imm12 != CSR_FRM) && (imm12 != CSR_FCSR)) illegal = 1'b1;
      end

      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: begin
        dec.pipe = PIPE_FMA;
        dec.rd = '{fp: 1'b1, num: rd_num};
        dec.rd_we = 1'b1;
        dec.rs1 = '{fp: 1'b1, num: rs1_num};
        dec.rs1_re = 1'b1;
        dec.rs2 = '{fp: 1'b1, num: rs2_num};
        dec.rs2_re = 1'b1;
        dec.rs3 = '{fp: 1'b1, num: rs3_num};
        dec.rs3_re = 1'b1;
        dec.rm = funct3;
        dec.func = 6'(int'(FMA_FMADD) + int'(opcode[3:2]));
        illegal = (inst_i[26:25] != 2'b00) || rm_bad;
      end

      OPC_OP_FP: begin
        dec.pipe = PIPE_FMA;
        dec.rd = '{fp: 1'b1, num: rd_num};
        dec.rd_we = 1'b1;
        dec.rs1 = '{fp: 1'b1, num: rs1_num};
        dec.rs1_re = 1'b1;
        dec.rs2 = '{fp: 1'b1, num: rs2_num};
        dec.rs2_re = 1'b1;
        dec.rm = funct3;
        unique case (funct7)
          7'b0000000: begin
            dec.func = 6'(FMA_FADD);
            illegal  = rm_bad;
          end
          7'b0000100: begin
            dec.func = 6'(FMA_FSUB);
            illegal  = rm_bad;
          end
          7'b0001000: begin
            dec.func = 6'(FMA_FMUL);
            illegal  = rm_bad;
          end
          7'b0001100: begin
            dec.pipe = PIPE_SFU;
            dec.func = 6'(SFU_FDIV);
            illegal  = rm_bad;
          end
          7'b0101100: begin
            dec.pipe = PIPE_SFU;
            dec.func = 6'(SFU_FSQRT);
            dec.rs2 = '0;
            dec.rs2_re = 1'b0;
            illegal = rm_bad || (rs2_num != 5'd0);
          end
          7'b0010000: begin
            dec.rm = '0;
            unique case (funct3)
              3'b000:  dec.func = 6'(FMA_FSGNJ);
              3'b001:  dec.func = 6'(FMA_FSGNJN);
              3'b010:  dec.func = 6'(FMA_FSGNJX);
              default: illegal = 1'b1;
            endcase
          end
          7'b0010100: begin
            dec.rm = '0;
            unique case (funct3)
              3'b000:  dec.func = 6'(FMA_FMIN);
              3'b001:  dec.func = 6'(FMA_FMAX);
              default: illegal = 1'b1;
            endcase
          end
          7'b1010000: begin
            dec.rm = '0;
            dec.rd.fp = 1'b0;
            unique case (funct3)
              3'b000:  dec.func = 6'(FMA_FLE);
              3'b001:  dec.func = 6'(FMA_FLT);
              3'b010:  dec.func = 6'(FMA_FEQ);
              default: illegal = 1'b1;
            endcase
          end
          7'b1100000: begin
            dec.rd.fp = 1'b0;
            dec.rs2 = '0;
            dec.rs2_re = 1'b0;
            dec.func = rs2_num[0] ? 6'(FMA_FCVT_WUS) : 6'(FMA_FCVT_WS);
            illegal = rm_bad || (rs2_num[4:1] != 4'd0);
          end
          7'b1101000: begin
            dec.rs1.fp = 1'b0;
            dec.rs2 = '0;
            dec.rs2_re = 1'b0;
            dec.func = rs2_num[0] ? 6'(FMA_FCVT_SWU) : 6'(FMA_FCVT_SW);
            illegal = rm_bad || (rs2_num[4:1] != 4'd0);
          end
          7'b1110000: begin
            dec.rm = '0;
            dec.rd.fp = 1'b0;
            dec.rs2 = '0;
            dec.rs2_re = 1'b0;
            dec.func = funct3[0] ? 6'(FMA_FCLASS) : 6'(FMA_FMV_XW);
            illegal = (rs2_num != 5'd0) || (funct3[2:1] != 2'b00);
          end
          7'b1111000: begin
            dec.rm = '0;
            dec.rs1.fp = 1'b0;
            dec.rs2 = '0;
            dec.rs2_re = 1'b0;
            dec.func = 6'(FMA_FMV_WX);
            illegal = (rs2_num != 5'd0) || (funct3 != 3'b000);
          end
          default: illegal = 1'b1;
        endcase
      end

      OPC_CUSTOM3: begin
        dec.pipe = PIPE_FMA;
        dec.rd = '{fp: 1'b1, num: rd_num};
        dec.rd_we = 1'b1;
        dec.rs1 = '{fp: 1'b1, num: rs1_num};
        dec.rs1_re = 1'b1;
        dec.rs2 = '{fp: 1'b1, num: rs2_num};
        dec.rs2_re = 1'b1;
        dec.rm = funct3;
        dec.imm[PK_IMM_BF16] = inst_i[25];
        if (inst_i[26]) begin
          // Matrix multiply-accumulate, with rd read as the accumulator
          dec.pipe = PIPE_MMA;
          dec.rs3 = '{fp: 1'b1, num: rd_num};
          dec.rs3_re = 1'b1;
          dec.imm[MMA_IMM_BF16] = inst_i[25];
          dec.imm[MMA_IMM_HALF] = inst_i[27];
          illegal = (inst_i[31:28] != 4'b0000) || rm_bad;
        end else begin
          unique case (funct5)
            5'b00000, 5'b00001, 5'b00010: begin
              dec.func = 6'(int'(PK_FADD) + int'(funct5[1:0]));
              if (rm_bad) illegal = 1'b1;
            end
            5'b00100: begin
              dec.rm = '0;
              unique case (funct3)
                3'b000:  dec.func = 6'(PK_FSGNJ);
                3'b001:  dec.func = 6'(PK_FSGNJN);
                3'b010:  dec.func = 6'(PK_FSGNJX);
                default: illegal = 1'b1;
              endcase
            end
            5'b00101: begin
              dec.rm = '0;
              unique case (funct3)
                3'b000:  dec.func = 6'(PK_FMIN);
                3'b001:  dec.func = 6'(PK_FMAX);
                default: illegal = 1'b1;
              endcase
            end
            5'b01000: begin
              dec.func = 6'(PK_FCVT_PS);
              if (rm_bad) illegal = 1'b1;
            end
            5'b01001: begin
              dec.func = 6'(PK_FCVT_SP);
              dec.rs2 = '0;
              dec.rs2_re = 1'b0;
              dec.imm[PK_IMM_ELEMENT] = rs2_num[0];
              if ((funct3 != 3'b000) || (rs2_num[4:1] != 4'd0)) illegal = 1'b1;
            end
            5'b10100: begin
              dec.rm = '0;
              dec.rd.fp = 1'b0;
              unique case (funct3)
                3'b000:  dec.func = 6'(PK_FLE);
                3'b001:  dec.func = 6'(PK_FLT);
                3'b010:  dec.func = 6'(PK_FEQ);
                default: illegal = 1'b1;
              endcase
            end
            5'b11000, 5'b11001, 5'b11010, 5'b11011: begin
              // The fused forms accumulate into rd, read as the third source.
              dec.rs3 = '{fp: 1'b1, num: rd_num};
              dec.rs3_re = 1'b1;
              dec.func = 6'(int'(PK_FMADD) + int'(funct5[1:0]));
              if (rm_bad) illegal = 1'b1;
            end
            default: illegal = 1'b1;
          endcase
        end
      end

      OPC_CUSTOM0: begin
        unique case (funct3)
          3'b000: begin
            dec.func = 6'(ALU_ID);
            dec.rd.num = rd_num;
            dec.rd_we = 1'b1;
            dec.imm = {20'b0, imm12};
            dec.use_imm = 1'b1;
            illegal = (rs1_num != 5'd0) || (imm12 > ID_NUM_WARPS);
          end
          3'b001: begin
            dec.ctrl = 1'b1;
            dec.imm  = {28'b0, imm12[3:0]};
            unique case (imm12[11:4])
              8'h00:   dec.func = 6'(ALU_CB_ADD);
              8'h10:   dec.func = 6'(ALU_CB_WAIT);
              8'h20:   dec.func = 6'(ALU_YIELD);
              8'h30:   dec.func = 6'(ALU_EXIT);
              8'h40:   dec.func = 6'(ALU_BAR_SYNC);
              default: illegal = 1'b1;
            endcase
            if (imm12[11:8] >= 4'h2 && imm12[3:0] != 4'h0) illegal = 1'b1;
            if (rd_num != 5'd0 || rs1_num != 5'd0) illegal = 1'b1;
            if (imm12[11:8] >= 4'h2) dec.imm = '0;
          end
          3'b010: begin
            dec.rd.num = rd_num;
            dec.rd_we = 1'b1;
            dec.rs1.num = rs1_num;
            dec.rs1_re = 1'b1;
            dec.func = 6'(int'(ALU_VOTE_ALL) + int'(imm12[1:0]));
            illegal = (imm12[11:2] != 10'd0);
          end
          3'b011: begin
            dec.rd.num = rd_num;
            dec.rd_we = 1'b1;
            dec.rs1.num = rs1_num;
            dec.rs1_re = 1'b1;
            dec.rs2.num = rs2_num;
            dec.rs2_re = 1'b1;
            dec.func = 6'(int'(ALU_SHFL_IDX) + int'(funct7[1:0]));
            illegal = (funct7[6:2] != 5'd0);
          end
          3'b100: begin
            dec.pipe = PIPE_SFU;
            dec.rd = '{fp: 1'b1, num: rd_num};
            dec.rd_we = 1'b1;
            dec.rs1 = '{fp: 1'b1, num: rs1_num};
            dec.rs1_re = 1'b1;
            dec.func = 6'(int'(SFU_RCP) + int'(imm12[2:0]));
            illegal = (imm12 > 12'd5);
          end
          default: illegal = 1'b1;
        endcase
      end

      default: illegal = 1'b1;
    endcase

    // x0 is never written
    if (!dec.rd.fp && dec.rd.num == 5'd0) begin
      dec.rd_we = 1'b0;
      dec.rd = '0;
    end
  end

  // REGISTER RANGE
  logic reg_bad;

  assign reg_bad = (dec.rd_we && {1'b0, dec.rd.num} >= reg_limit_i) ||
      (dec.rs1_re && {1'b0, dec.rs1.num} >= reg_limit_i) ||
      (dec.rs2_re && {1'b0, dec.rs2.num} >= reg_limit_i) ||
      (dec.rs3_re && {1'b0, dec.rs3.num} >= reg_limit_i);

  // TRAPS
  logic is_ecall;
  logic is_ebreak;

  assign is_ecall  = (inst_i == INSN_ECALL);
  assign is_ebreak = (inst_i == INSN_EBREAK);

  always_comb begin
    uop_o = dec;
    if (is_ecall || is_ebreak || illegal || reg_bad) begin
      uop_o = '0;
      uop_o.pipe = PIPE_NONE;
      uop_o.ctrl = 1'b1;
      if (is_ecall) uop_o.trap = CAUSE_ECALL;
      else if (is_ebreak) uop_o.trap = CAUSE_EBREAK;
      else if (illegal) uop_o.trap = CAUSE_ILLEGAL_INSN;
      else uop_o.trap = CAUSE_ILLEGAL_REG;
    end
  end

endmodule
