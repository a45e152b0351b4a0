// Register fields, classes, moves and in-group links of one decode group.
module rmr_group_decode
  import rmr_pkg::*;
#(
    parameter rmr_cfg_t Cfg = RmrCfgDefault,
    parameter type decode_req_t = logic,
    parameter type dec_slot_t = logic,
    localparam int unsigned W = Cfg.Width
) (
    input  decode_req_t         group_i,
    output dec_slot_t   [W-1:0] dec_o
);

  localparam int unsigned ArchBits = rmr_arch_bits(Cfg);
  localparam int unsigned Sources = 3;
  localparam int unsigned RegFieldBits = 5;

  // OPCODES
  localparam logic [6:0] OpLui = 7'b0110111;
  localparam logic [6:0] OpAuipc = 7'b0010111;
  localparam logic [6:0] OpJal = 7'b1101111;
  localparam logic [6:0] OpJalr = 7'b1100111;
  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [6:0] OpLoad = 7'b0000011;
  localparam logic [6:0] OpStore = 7'b0100011;
  localparam logic [6:0] OpImm = 7'b0010011;
  localparam logic [6:0] OpImm32 = 7'b0011011;
  localparam logic [6:0] OpReg = 7'b0110011;
  localparam logic [6:0] OpReg32 = 7'b0111011;
  localparam logic [6:0] OpAmo = 7'b0101111;
  localparam logic [6:0] OpSystem = 7'b1110011;
  localparam logic [6:0] OpLoadFp = 7'b0000111;
  localparam logic [6:0] OpStoreFp = 7'b0100111;
  localparam logic [6:0] OpMadd = 7'b1000011;
  localparam logic [6:0] OpMsub = 7'b1000111;
  localparam logic [6:0] OpNmsub = 7'b1001011;
  localparam logic [6:0] OpNmadd = 7'b1001111;
  localparam logic [6:0] OpFp = 7'b1010011;

  // FUNCTION FIELDS
  localparam logic [2:0] Funct3AddSub = 3'b000;
  localparam logic [2:0] Funct3Xor = 3'b100;
  localparam logic [2:0] Funct3Or = 3'b110;
  localparam logic [2:0] Funct3And = 3'b111;
  localparam logic [2:0] Funct3Double = 3'b011;  // ld, sd, fld, fsd
  localparam logic [2:0] Funct3Sgnj = 3'b000;
  localparam logic [6:0] Funct7Base = 7'b0000000;
  localparam logic [6:0] Funct7Sub = 7'b0100000;
  localparam logic [1:0] FmtDouble = 2'b01;

  // OP-FP GROUPS, BITS [31:27]
  localparam logic [4:0] FpAdd = 5'b00000;
  localparam logic [4:0] FpSub = 5'b00001;
  localparam logic [4:0] FpMul = 5'b00010;
  localparam logic [4:0] FpDiv = 5'b00011;
  localparam logic [4:0] FpSgnj = 5'b00100;
  localparam logic [4:0] FpMinMax = 5'b00101;
  localparam logic [4:0] FpCvtFp = 5'b01000;
  localparam logic [4:0] FpSqrt = 5'b01011;
  localparam logic [4:0] FpCompare = 5'b10100;
  localparam logic [4:0] FpCvtToInt = 5'b11000;
  localparam logic [4:0] FpMoveToInt = 5'b11100;
  localparam logic [4:0] FpCvtFromInt = 5'b11010;
  localparam logic [4:0] FpMoveFromInt = 5'b11110;

  typedef enum logic [1:0] {
    RegNone = 2'd0,
    RegInt  = 2'd1,
    RegFp   = 2'd2
  } reg_class_e;

  typedef logic [ArchBits-1:0] arch_t;

  typedef struct packed {
    logic                rd_valid;
    logic                rd_fp;
    logic                rd_int;      // integer other than x0
    arch_t               rd;
    logic [Sources-1:0]  src_valid;
    logic [Sources-1:0]  src_fp;
    logic [Sources-1:0]  src_int;
    arch_t [Sources-1:0] src;
    logic                move;
    logic                move_src;
    logic                zero_idiom;
    rmr_mem_e            mem;
    logic                branch;
  } insn_info_t;

  if (ArchBits > RegFieldBits) begin : gen_arch_check
    $error("rmr_group_decode: more architectural registers than a register field holds");
  end

  // SINGLE INSTRUCTION
  function automatic insn_info_t decode_insn(logic [31:0] insn);
    insn_info_t info;
    reg_class_e rd_class;
    reg_class_e [Sources-1:0] src_class;
    logic [6:0] opcode;
    logic [2:0] funct3;
    logic [6:0] funct7;
    logic [4:0] fp_group;
    arch_t rd;
    arch_t rs1;
    arch_t rs2;
    arch_t rs3;
    logic rs1_zero;
    logic rs2_zero;
    logic same_sources;
    logic imm_zero;
    logic is_addi;
    logic is_addiw;
    logic is_ori;
    logic is_xori;
    logic is_andi;
    logic is_add;
    logic is_addw;
    logic is_sub;
    logic is_subw;
    logic is_or;
    logic is_xor;
    logic is_and;
    logic zero_result;
    logic move_rs1;
    logic move_rs2;
    logic unused_rd_high;

    info = '0;
    rd_class = RegNone;
    src_class = {Sources{RegNone}};
    opcode = insn[6:0];
    funct3 = insn[14:12];
    funct7 = insn[31:25];
    fp_group = insn[31:27];
    rd = insn[7+:ArchBits];
    rs1 = insn[15+:ArchBits];
    rs2 = insn[20+:ArchBits];
    rs3 = insn[27+:ArchBits];
    // Narrow builds ignore the high register bits
    unused_rd_high = ^insn[11:7];

    // Register classes
    unique case (opcode)
      OpLui, OpAuipc, OpJal: rd_class = RegInt;
      OpJalr, OpLoad, OpImm, OpImm32: begin
        rd_class = RegInt;
        src_class[0] = RegInt;
      end
      OpBranch, OpStore: begin
        src_class[0] = RegInt;
        src_class[1] = RegInt;
      end
      OpReg, OpReg32, OpAmo: begin
        rd_class = RegInt;
        src_class[0] = RegInt;
        src_class[1] = RegInt;
      end
      OpSystem: begin
        if (funct3[1:0] != 2'b00) rd_class = RegInt;
        if (funct3[1:0] != 2'b00 && !funct3[2]) src_class[0] = RegInt;
      end
      OpLoadFp: begin
        rd_class = RegFp;
        src_class[0] = RegInt;
      end
      OpStoreFp: begin
        src_class[0] = RegInt;
        src_class[1] = RegFp;
      end
      OpMadd, OpMsub, OpNmsub, OpNmadd: begin
        rd_class  = RegFp;
        src_class = {Sources{RegFp}};
      end
      OpFp: begin
        unique case (fp_group)
          FpAdd, FpSub, FpMul, FpDiv, FpSgnj, FpMinMax: begin
            rd_class = RegFp;
            src_class[0] = RegFp;
            src_class[1] = RegFp;
          end
          FpSqrt, FpCvtFp: begin
            rd_class = RegFp;
            src_class[0] = RegFp;
          end
          FpCompare: begin
            rd_class = RegInt;
            src_class[0] = RegFp;
            src_class[1] = RegFp;
          end
          FpCvtToInt, FpMoveToInt: begin
            rd_class = RegInt;
            src_class[0] = RegFp;
          end
          FpCvtFromInt, FpMoveFromInt: begin
            rd_class = RegFp;
            src_class[0] = RegInt;
          end
          default: ;
        endcase
      end
      default: ;
    endcase

    // Register fields
    info.rd_fp = rd_class == RegFp;
    info.rd_int = rd_class == RegInt && rd != '0;
    info.rd_valid = info.rd_fp || info.rd_int;
    info.rd = rd;
    for (int k = 0; k < Sources; k++) begin
      info.src_valid[k] = src_class[k] != RegNone;
      info.src_fp[k] = src_class[k] == RegFp;
      info.src_int[k] = src_class[k] == RegInt;
    end
    info.src[0] = rs1;
    info.src[1] = rs2;
    info.src[2] = rs3;

    // Integer forms with a known result
    rs1_zero = rs1 == '0;
    rs2_zero = rs2 == '0;
    same_sources = rs1 == rs2;
    imm_zero = insn[31:20] == '0;
    is_addi = opcode == OpImm && funct3 == Funct3AddSub;
    is_addiw = opcode == OpImm32 && funct3 == Funct3AddSub;
    is_ori = opcode == OpImm && funct3 == Funct3Or;
    is_xori = opcode == OpImm && funct3 == Funct3Xor;
    is_andi = opcode == OpImm && funct3 == Funct3And;
    is_add = opcode == OpReg && funct3 == Funct3AddSub && funct7 == Funct7Base;
    is_addw = opcode == OpReg32 && funct3 == Funct3AddSub && funct7 == Funct7Base;
    is_sub = opcode == OpReg && funct3 == Funct3AddSub && funct7 == Funct7Sub;
    is_subw = opcode == OpReg32 && funct3 == Funct3AddSub && funct7 == Funct7Sub;
    is_or = opcode == OpReg && funct3 == Funct3Or && funct7 == Funct7Base;
    is_xor = opcode == OpReg && funct3 == Funct3Xor && funct7 == Funct7Base;
    is_and = opcode == OpReg && funct3 == Funct3And && funct7 == Funct7Base;

    // Zero idioms
    zero_result = ((is_addi || is_addiw || is_ori || is_xori) && rs1_zero && imm_zero)
        || (is_andi && (rs1_zero || imm_zero))
        || ((is_add || is_addw || is_or || is_xor || is_sub || is_subw) && rs1_zero && rs2_zero)
        || ((is_xor || is_sub || is_subw) && same_sources)
        || (is_and && (rs1_zero || rs2_zero))
        || (opcode == OpLui && insn[31:12] == '0);
    // Every form below has a fixed destination class, so only x0 is tested
    // and these flags need not wait for the class decode.
    info.zero_idiom = zero_result && rd != '0;

    // Moves
    move_rs1 = (is_addi && imm_zero && !rs1_zero) || ((is_add || is_or) && rs2_zero && !rs1_zero)
        || (opcode == OpFp && fp_group == FpSgnj && funct3 == Funct3Sgnj
            && insn[26:25] == FmtDouble && same_sources);
    move_rs2 = (is_add || is_or) && rs1_zero && !rs2_zero;
    info.move = (move_rs1 || move_rs2) && (rd != '0 || opcode == OpFp);
    info.move_src = move_rs2 && rd != '0;

    // Memory kind and branches
    unique case (opcode)
      OpLoad: info.mem = funct3 == Funct3Double ? RmrMemLd : RmrMemLoadOther;
      OpLoadFp: info.mem = funct3 == Funct3Double ? RmrMemFld : RmrMemLoadOther;
      OpStore: info.mem = funct3 == Funct3Double ? RmrMemSd : RmrMemStoreOther;
      OpStoreFp: info.mem = funct3 == Funct3Double ? RmrMemFsd : RmrMemStoreOther;
      default: info.mem = RmrMemNone;
    endcase
    info.branch = opcode == OpBranch || opcode == OpJalr;

    return info;
  endfunction

  // PER SLOT
  insn_info_t [W-1:0] info;

  always_comb begin
    for (int i = 0; i < W; i++) begin
      info[i] = group_i.slot[i].valid ? decode_insn(group_i.slot[i].insn) : '0;
    end
  end

  // LINKS IN THE GROUP
  // The register fields are compared as encoded, so the compares run beside
  // the class decode. A link is the youngest older writer, one-hot.
  function automatic logic [W-1:0] youngest(logic [W-1:0] hits);
    logic [W-1:0] pick;
    for (int m = 0; m < W; m++) begin
      pick[m] = hits[m] && (hits >> (m + 1)) == '0;
    end
    return pick;
  endfunction

  logic [W-1:0][Sources-1:0][W-1:0] src_hit;  // older slots writing the source
  logic [W-1:0][W-1:0] rd_hit;  // other slots writing the destination

  always_comb begin
    for (int i = 0; i < W; i++) begin
      src_hit[i] = '0;
      rd_hit[i]  = '0;
      for (int j = 0; j < W; j++) begin
        for (int k = 0; k < Sources; k++) begin
          if (j < i && (info[j].rd_fp && info[i].src_fp[k] || info[j].rd_int && info[i].src_int[k])
              && info[j].rd == info[i].src[k]) begin
            src_hit[i][k][j] = 1'b1;
          end
        end
        if (j != i && (info[j].rd_fp && info[i].rd_fp || info[j].rd_int && info[i].rd_int)
            && info[j].rd == info[i].rd) begin
          rd_hit[i][j] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < W; i++) begin
      logic [W-1:0] older;
      older = (W'(1) << i) - W'(1);

      dec_o[i] = '0;
      dec_o[i].valid = group_i.slot[i].valid;
      dec_o[i].rd_valid = info[i].rd_valid;
      dec_o[i].rd_fp = info[i].rd_fp;

      // The fields leave as encoded, even from an empty slot, so the map
      // reads need not wait for the decode.
      dec_o[i].rd = group_i.slot[i].insn[7+:ArchBits];
      dec_o[i].src_valid = info[i].src_valid;
      dec_o[i].src_fp = info[i].src_fp;
      dec_o[i].src[0] = group_i.slot[i].insn[15+:ArchBits];
      dec_o[i].src[1] = group_i.slot[i].insn[20+:ArchBits];
      dec_o[i].src[2] = group_i.slot[i].insn[27+:ArchBits];
      dec_o[i].move = info[i].move;
      dec_o[i].move_src = info[i].move_src;
      dec_o[i].zero_idiom = info[i].zero_idiom;
      dec_o[i].mem = info[i].mem;
      dec_o[i].branch = info[i].branch;
      for (int k = 0; k < Sources; k++) begin
        dec_o[i].src_link[k]   = src_hit[i][k] != '0;
        dec_o[i].src_writer[k] = youngest(src_hit[i][k]);
      end
      dec_o[i].old_link = (rd_hit[i] & older) != '0;
      dec_o[i].old_writer = youngest(rd_hit[i] & older);
      dec_o[i].last_writer = info[i].rd_valid && (rd_hit[i] & ~older) == '0;
    end
  end

  // Fields the decoder does not read
  logic unused_fields;
  always_comb begin
    unused_fields = ^group_i.history;
    for (int i = 0; i < W; i++) begin
      unused_fields ^= ^{group_i.slot[i].pc, group_i.slot[i].low_conf, group_i.slot[i].payload};
    end
  end

  // ASSERTIONS
  // A link bit agrees with its writer vector, so a nonzero vector with no
  // second bit set is one-hot.
  always_comb begin
    for (int i = 0; i < W; i++) begin
      if (!dec_o[i].valid) begin
        assert final ({dec_o[i].rd_valid, dec_o[i].src_valid, dec_o[i].src_link, dec_o[i].src_writer,
                       dec_o[i].old_link, dec_o[i].old_writer, dec_o[i].last_writer, dec_o[i].move,
                       dec_o[i].zero_idiom, dec_o[i].mem, dec_o[i].branch} == '0)
        else $error("invalid slot %0d carries fields", i);
      end
      if (dec_o[i].move || dec_o[i].zero_idiom) begin
        assert final (dec_o[i].rd_valid && !(dec_o[i].move && dec_o[i].zero_idiom))
        else $error("slot %0d move or zero idiom without a destination", i);
      end
      if (dec_o[i].zero_idiom) begin
        assert final (!dec_o[i].rd_fp)
        else $error("slot %0d FP zero idiom", i);
      end
      if (dec_o[i].move) begin
        assert final (dec_o[i].src_valid[2'(dec_o[i].move_src)]
                      && dec_o[i].src_fp[2'(dec_o[i].move_src)] == dec_o[i].rd_fp
                      && (dec_o[i].rd_fp || dec_o[i].src[2'(dec_o[i].move_src)] != '0))
        else $error("slot %0d move without a usable source", i);
      end
      for (int k = 0; k < Sources; k++) begin
        assert final (dec_o[i].src_link[k] == (dec_o[i].src_writer[k] != '0))
        else $error("slot %0d source %0d link and writer disagree", i, k);
        if (dec_o[i].src_link[k]) begin
          assert final (dec_o[i].src_valid[k] && (dec_o[i].src_writer[k] >> i) == '0
                        && (dec_o[i].src_writer[k] & (dec_o[i].src_writer[k] - 1'b1)) == '0
                        && (dec_o[i].src_fp[k] || dec_o[i].src[k] != '0))
          else $error("slot %0d source %0d linked to a younger slot or x0", i, k);
        end
      end
      assert final (dec_o[i].old_link == (dec_o[i].old_writer != '0))
      else $error("slot %0d old link and writer disagree", i);
      if (dec_o[i].old_link) begin
        assert final (dec_o[i].rd_valid && (dec_o[i].old_writer >> i) == '0
                      && (dec_o[i].old_writer & (dec_o[i].old_writer - 1'b1)) == '0)
        else $error("slot %0d old mapping linked to a younger slot", i);
      end
    end
  end

endmodule
