// Branch decode of one instruction

module ol_predec_insn
  import ol_pkg::*;
(
    input  logic     [31:0] insn_i,
    output logic            rvc_o,
    output br_kind_t        kind_o,
    output pc_t             imm_o
);

  localparam int unsigned PcBits = $bits(pc_t);

  // Immediate widths in parcels
  localparam int unsigned JalImmBits = 20;
  localparam int unsigned BranchImmBits = 12;
  localparam int unsigned CjImmBits = 11;
  localparam int unsigned CbImmBits = 8;

  logic [4:0] rd;
  logic [4:0] rs1;
  logic [4:0] c_rs1;
  logic [4:0] c_rs2;
  logic rd_link;
  logic rs1_link;
  logic c_rs1_link;
  logic [JalImmBits-1:0] jal_imm;
  logic [BranchImmBits-1:0] branch_imm;
  logic [CjImmBits-1:0] cj_imm;
  logic [CbImmBits-1:0] cb_imm;

  // Register fields
  assign rd = insn_i[11:7];
  assign rs1 = insn_i[19:15];
  assign c_rs1 = insn_i[11:7];
  assign c_rs2 = insn_i[6:2];
  assign rd_link = rd == 5'd1 || rd == 5'd5;
  assign rs1_link = rs1 == 5'd1 || rs1 == 5'd5;
  assign c_rs1_link = c_rs1 == 5'd1 || c_rs1 == 5'd5;

  // Immediates, bit 0 dropped
  assign jal_imm = {insn_i[31], insn_i[19:12], insn_i[20], insn_i[30:21]};
  assign branch_imm = {insn_i[31], insn_i[7], insn_i[30:25], insn_i[11:8]};
  assign cj_imm = {
    insn_i[12], insn_i[8], insn_i[10:9], insn_i[6], insn_i[7], insn_i[2], insn_i[11], insn_i[5:3]
  };
  assign cb_imm = {insn_i[12], insn_i[6:5], insn_i[2], insn_i[11:10], insn_i[4:3]};

  // Classify
  always_comb begin
    rvc_o  = insn_i[1:0] != 2'b11;
    kind_o = BR_NONE;
    imm_o  = '0;
    if (rvc_o) begin
      case ({
        insn_i[15:13], insn_i[1:0]
      })
        // c.j
        5'b101_01: begin
          kind_o = BR_JAL;
          imm_o  = {{(PcBits - CjImmBits) {cj_imm[CjImmBits-1]}}, cj_imm};
        end
        // c.beqz, c.bnez
        5'b110_01, 5'b111_01: begin
          kind_o = BR_COND;
          imm_o  = {{(PcBits - CbImmBits) {cb_imm[CbImmBits-1]}}, cb_imm};
        end
        // c.jr, c.jalr (c.mv, c.add and c.ebreak share the encoding)
        5'b100_10: begin
          if (c_rs2 == 5'd0 && c_rs1 != 5'd0) begin
            if (!insn_i[12]) begin
              kind_o = c_rs1_link ? BR_RET : BR_IJMP;
            end else begin
              kind_o = c_rs1 == 5'd5 ? BR_RETCALL : BR_ICALL;
            end
          end
        end
        default: ;
      endcase
    end else begin
      case (insn_i[6:0])
        // jal
        7'b1101111: begin
          kind_o = rd_link ? BR_CALL : BR_JAL;
          imm_o  = {{(PcBits - JalImmBits) {jal_imm[JalImmBits-1]}}, jal_imm};
        end
        // jalr
        7'b1100111: begin
          if (insn_i[14:12] == 3'b000) begin
            if (rd_link && rs1_link && rd != rs1) begin
              kind_o = BR_RETCALL;
            end else if (rd_link) begin
              kind_o = BR_ICALL;
            end else if (rs1_link) begin
              kind_o = BR_RET;
            end else begin
              kind_o = BR_IJMP;
            end
          end
        end
        // conditional branches, funct3 010 and 011 are reserved
        7'b1100011: begin
          if (insn_i[14:13] != 2'b01) begin
            kind_o = BR_COND;
            imm_o  = {{(PcBits - BranchImmBits) {branch_imm[BranchImmBits-1]}}, branch_imm};
          end
        end
        default: ;
      endcase
    end
  end

endmodule
