// jc_ex testbench environment: stimulus, model and scoreboard

package jc_ex_env_pkg;

  import jc_ex_ref_pkg::*;

  localparam int PORTS = 4;
  localparam int RECORDS_N = 96;
  localparam int TAGS_N = 16;
  localparam int HARTS_N = 2;
  localparam int HART_TAG_CAP = 6;
  localparam int ERROR_LIMIT = 20;
  localparam int PREG_LIMIT = 192;

  // Operation kinds
  localparam int KIND_ALU = 0;
  localparam int KIND_BRU = 1;
  localparam int KIND_MUL = 2;
  localparam int KIND_DIV = 3;

  // Tag states
  localparam int TAG_FREE = 0;
  localparam int TAG_PENDING = 1;
  localparam int TAG_INFLIGHT = 2;

  // Operation as the issue side drives it, with its expected results
  typedef struct {
    bit valid;
    int kind;
    bit [3:0] fu;
    bit [4:0] op;
    bit word;
    bit [63:0] rs1;
    bit [63:0] rs2;
    bit [31:0] imm;
    bit use_imm;
    bit [40:0] pc;
    bit rvc;
    bit pred_taken;
    bit [40:0] pred_target;
    bit [5:0] bpq;
    bit call;
    bit ret;
    bit [7:0] prd;
    bit rd_we;
    bit [6:0] rob_id;
    bit hart;
    bit [15:0] mask;
    bit [3:0] tag;
    bit [63:0] data;
    branch_t branch;
    int latency;
  } uop_t;

  // Model record of an operation inside jc_ex
  typedef struct {
    bit used;
    uop_t uop;
    int port;
    longint ex_cycle;
    longint wb_cycle;
    bit alive;
    longint kill_cycle;
  } record_t;

  // An empty operation and record: every field of bit type starts at zero
  function automatic uop_t no_uop();
    uop_t uop;
    return uop;
  endfunction

  function automatic record_t no_record();
    record_t rec;
    return rec;
  endfunction


  // Outputs of jc_ex sampled in one cycle
  typedef struct {
    bit cmp_valid[4];
    bit wb_valid[4];
    bit [7:0] wb_prd[4];
    bit [63:0] wb_data[4];
    bit [6:0] rob_id[4];
    bit hart[4];
    bit res_valid;
    bit res_mispredict;
    bit [3:0] res_tag;
    bit res_hart;
    bit [6:0] res_rob_id;
    bit [40:0] res_redirect_pc;
    bit res_taken;
    bit [40:0] res_target;
    bit [5:0] res_bpq;
    bit res_call;
    bit res_ret;
    bit [1:0] res_kind;
    bit mul_wkup_valid;
    bit [7:0] mul_wkup_prd;
    bit div_busy;
    bit div_wb_req;
    bit div_wkup_valid;
    bit [7:0] div_wkup_prd;
    bit brk_valid;
    bit brk_mispredict;
    bit [3:0] brk_tag;
    bit flush_valid;
    bit flush_hart;
  } sample_t;

  // Corner operands
  localparam int CORNERS_N = 14;
  localparam xword_t CORNER[CORNERS_N] = '{
      64'd0,
      64'd1,
      64'hffff_ffff_ffff_ffff,
      64'd2,
      64'hffff_ffff_ffff_fffe,
      64'h8000_0000_0000_0000,
      64'h7fff_ffff_ffff_ffff,
      64'h0000_0000_8000_0000,
      64'hffff_ffff_8000_0000,
      64'h0000_0000_7fff_ffff,
      64'h0000_0000_ffff_ffff,
      64'hdead_beef_8000_0000,
      64'h5a5a_5a5a_ffff_ffff,
      64'h0000_0001_0000_0000
  };

  localparam bit [4:0] BRANCH_OPS[8] = '{
      OP_BR_EQ,
      OP_BR_NE,
      OP_BR_LT,
      OP_BR_GE,
      OP_BR_LTU,
      OP_BR_GEU,
      OP_BR_JAL,
      OP_BR_JALR
  };

  class jc_ex_env;

    // Random numbers (xorshift64), the same on every simulator
    logic [63:0] rng_state;

    function logic [63:0] rnd64();
      rng_state = rng_state ^ (rng_state << 13);
      rng_state = rng_state ^ (rng_state >> 7);
      rng_state = rng_state ^ (rng_state << 17);
      return rng_state;
    endfunction

    function int rnd(input int limit);
      logic [63:0] value;
      value = rnd64();
      return int'(value[62:32] % limit);
    endfunction

    function bit chance(input int percent);
      return rnd(100) < percent;
    endfunction

    function xword_t rnd_operand();
      case (rnd(
          10
      ))
        0, 1, 2: return CORNER[rnd(CORNERS_N)];
        3: return sext32(rnd64() >> 32);
        4: return rnd64() >> 32;
        5: return sext32(32'(rnd(64)) - 32'd32);
        6: return rnd64() >> rnd(64);
        default: return rnd64();
      endcase
    endfunction

    function logic [5:0] rnd_shamt();
      case (rnd(
          6
      ))
        0: return 6'd0;
        1: return 6'd31;
        2: return 6'd32;
        3: return 6'd63;
        default: return 6'(rnd(64));
      endcase
    endfunction

    // A fetch PC: bare, Sv39, or near the end of either range
    function pc_t rnd_pc();
      logic [63:0] value;
      value = rnd64();
      case (rnd(
          6
      ))
        0: return {1'b0, value[39:1], 1'b0};
        1: return {1'b0, 28'hfff_ffff, value[11:1], 1'b0};
        2: return {3'b000, 26'h3ff_ffff, value[11:1], 1'b0};
        3: return {3'b111, 26'd0, value[11:1], 1'b0};
        default: return {{3{value[38]}}, value[37:1], 1'b0};
      endcase
    endfunction

    // Test state
    longint cycle;
    bit kills_on;
    bit issue_on;
    int flush_permille;
    int errors;
    int checked[4];
    int killed[4];
    int kill_stage_mul[5];
    int kill_stage_div[5];
    int kill_stage_alu[2];
    int kill_stage_bru[2];
    int mispredicts;
    int resolutions;
    int kind_right[10];
    int kind_wrong[10];
    int narrowed_targets;
    int flushes;
    int resets;
    int wakeups_checked;
    int slot_requests_checked;
    int busy_cycles_checked;

    record_t records[RECORDS_N];
    uop_t stage_rr[PORTS];
    uop_t stage_ex[PORTS];
    bit div_sel_rr;
    bit div_sel_ex;

    int tag_state[TAGS_N];
    bit tag_hart[TAGS_N];
    logic [15:0] tag_mask[TAGS_N];

    // Directed multiply and divide operand pairs
    uop_t directed_mul[$];
    uop_t directed_div[$];

    function void fail(input string message);
      errors++;
      if (errors <= ERROR_LIMIT) $display("jc_ex_tb: cycle %0d: ERROR %s", cycle, message);
    endfunction

    // Kill decision of the unit specification
    function bit is_killed(input logic [15:0] mask, input bit hart, input bit kv, input bit km,
                           input logic [3:0] kt, input bit fv, input bit fh);
      return (kv && km && mask[kt]) || (fv && (fh == hart));
    endfunction

    function void free_tag(input logic [3:0] tag);
      tag_state[tag] = TAG_FREE;
    endfunction

    function logic [15:0] rnd_mask(input bit hart);
      logic [15:0] mask;
      mask = '0;
      if (!kills_on) return mask;
      for (int tag = 0; tag < TAGS_N; tag++) begin
        if (tag_state[tag] != TAG_FREE && tag_hart[tag] == hart && chance(50)) mask[tag] = 1'b1;
      end
      return mask;
    endfunction

    function void fill_common(inout uop_t uop, input bit hart);
      uop.hart = hart;
      uop.mask = rnd_mask(hart);
      uop.prd = 8'(rnd(PREG_LIMIT));
      uop.rd_we = chance(90);
      uop.rob_id = 7'(rnd(128));
      uop.pc = rnd_pc();
      uop.rvc = chance(50);
      uop.pred_taken = chance(50);
      uop.pred_target = rnd_pc();
      uop.bpq = 6'(rnd(64));
      uop.call = chance(50);
      uop.ret = chance(50);
      uop.use_imm = chance(50);
      uop.imm = 32'(rnd64());
      uop.tag = 4'(rnd(16));
    endfunction

    function uop_t new_alu();
      uop_t uop;
      logic [5:0] shamt;
      logic [63:0] bits;
      logic [4:0] ops[12] = '{
          OP_ALU_ADD,
          OP_ALU_SUB,
          OP_ALU_SLL,
          OP_ALU_SLT,
          OP_ALU_SLTU,
          OP_ALU_XOR,
          OP_ALU_SRL,
          OP_ALU_SRA,
          OP_ALU_OR,
          OP_ALU_AND,
          OP_ALU_LUI,
          OP_ALU_AUIPC
      };
      fill_common(uop, bit'(rnd(HARTS_N)));
      uop.valid = 1'b1;
      uop.kind = KIND_ALU;
      uop.fu = FU_ALU;
      uop.op = ops[rnd(12)];
      uop.rs1 = rnd_operand();
      uop.rs2 = rnd_operand();
      uop.word = 1'b0;
      case (uop.op)
        OP_ALU_ADD, OP_ALU_SLL, OP_ALU_SRL, OP_ALU_SRA: uop.word = chance(40);
        OP_ALU_SUB: begin
          uop.word = chance(40);
          uop.use_imm = 1'b0;
        end
        default: ;
      endcase
      shamt = rnd_shamt();
      bits  = rnd64();
      case (uop.op)
        OP_ALU_SLL, OP_ALU_SRL, OP_ALU_SRA: begin
          if (uop.use_imm) uop.imm = {26'd0, shamt[5] && !uop.word, shamt[4:0]};
          else uop.rs2 = {bits[63:6], shamt};
        end
        OP_ALU_LUI, OP_ALU_AUIPC: uop.imm = {bits[19:0], 12'd0};
        default: begin
          if (uop.use_imm) uop.imm = {{20{bits[11]}}, bits[11:0]};
          if (uop.use_imm && chance(20)) uop.imm = CORNER[rnd(CORNERS_N)][31:0];
        end
      endcase
      uop.data = ref_alu(uop.op, uop.word, uop.rs1, uop.rs2, uop.imm, uop.use_imm, uop.pc);
      uop.latency = 1;
      return uop;
    endfunction

    function uop_t new_mul(input bit directed, input uop_t given);
      uop_t uop;
      logic [4:0] ops[4] = '{OP_MUL_MUL, OP_MUL_MULH, OP_MUL_MULHSU, OP_MUL_MULHU};
      fill_common(uop, bit'(rnd(HARTS_N)));
      uop.valid = 1'b1;
      uop.kind = KIND_MUL;
      uop.fu = FU_MUL;
      if (directed) begin
        uop.op   = given.op;
        uop.word = given.word;
        uop.rs1  = given.rs1;
        uop.rs2  = given.rs2;
      end else begin
        uop.op   = ops[rnd(4)];
        uop.word = (uop.op == OP_MUL_MUL) && chance(30);
        uop.rs1  = rnd_operand();
        uop.rs2  = rnd_operand();
      end
      uop.data = ref_mul(uop.op, uop.word, uop.rs1, uop.rs2);
      uop.latency = 3;
      return uop;
    endfunction

    function uop_t new_div(input bit directed, input uop_t given);
      uop_t uop;
      fill_common(uop, bit'(rnd(HARTS_N)));
      uop.valid = 1'b1;
      uop.kind = KIND_DIV;
      uop.fu = FU_DIV;
      if (directed) begin
        uop.op   = given.op;
        uop.word = given.word;
        uop.rs1  = given.rs1;
        uop.rs2  = given.rs2;
      end else begin
        uop.op   = 5'(rnd(4));
        uop.word = chance(40);
        uop.rs1  = rnd_operand();
        uop.rs2  = chance(10) ? 64'd0 : rnd_operand();
      end
      uop.data = ref_div(uop.op, uop.word, uop.rs1, uop.rs2);
      uop.latency = ref_div_latency(uop.op, uop.word, uop.rs1, uop.rs2);
      return uop;
    endfunction

    function uop_t new_branch(input int tag);
      uop_t uop;
      logic [63:0] bits;
      logic [4:0] ops[8] = '{
          OP_BR_EQ,
          OP_BR_NE,
          OP_BR_LT,
          OP_BR_GE,
          OP_BR_LTU,
          OP_BR_GEU,
          OP_BR_JAL,
          OP_BR_JALR
      };
      fill_common(uop, tag_hart[tag]);
      uop.valid = 1'b1;
      uop.kind = KIND_BRU;
      uop.fu = FU_BRU;
      uop.op = ops[rnd(8)];
      uop.tag = 4'(tag);
      uop.mask = tag_mask[tag];
      uop.rs1 = rnd_operand();
      uop.rs2 = chance(30) ? uop.rs1 : rnd_operand();
      bits = rnd64();
      case (uop.op)
        OP_BR_JAL: begin
          uop.imm   = {{11{bits[20]}}, bits[20:1], 1'b0};
          uop.rd_we = chance(70);
        end
        OP_BR_JALR: begin
          uop.imm   = {{20{bits[11]}}, bits[11:0]};
          uop.rd_we = chance(70);
        end
        default: begin
          uop.imm   = {{19{bits[12]}}, bits[12:1], 1'b0};
          uop.rd_we = 1'b0;
        end
      endcase
      uop.branch = ref_branch(uop.op, uop.rs1, uop.rs2, uop.imm, uop.pc, uop.rvc, 1'b0, '0);
      uop.pred_taken = chance(50) ? uop.branch.taken : chance(50);
      case (rnd(
          4
      ))
        0: uop.pred_target = rnd_pc();
        1: uop.pred_target = uop.branch.target ^ (41'd1 << (1 + rnd(40)));
        default: uop.pred_target = uop.branch.target;
      endcase
      uop.branch = ref_branch(uop.op, uop.rs1, uop.rs2, uop.imm, uop.pc, uop.rvc, uop.pred_taken,
                              uop.pred_target);
      uop.data = uop.branch.link;
      uop.latency = 1;
      return uop;
    endfunction

    // Build the directed operand pairs
    function void build_directed();
      uop_t given;
      logic [4:0] mul_ops[4] = '{OP_MUL_MUL, OP_MUL_MULH, OP_MUL_MULHSU, OP_MUL_MULHU};
      for (int a = 0; a < CORNERS_N; a++) begin
        for (int b = 0; b < CORNERS_N; b++) begin
          given.rs1 = CORNER[a];
          given.rs2 = CORNER[b];
          for (int op = 0; op < 5; op++) begin
            given.op   = (op < 4) ? mul_ops[op] : OP_MUL_MUL;
            given.word = (op == 4);
            directed_mul.push_back(given);
          end
          for (int op = 0; op < 8; op++) begin
            given.op   = 5'(op % 4);
            given.word = (op >= 4);
            directed_div.push_back(given);
          end
        end
      end
    endfunction

    // Record an operation entering EX
    function void add_record(input int port, input uop_t uop);
      for (int index = 0; index < RECORDS_N; index++) begin
        if (!records[index].used) begin
          records[index] = no_record();
          records[index].used = 1'b1;
          records[index].uop = uop;
          records[index].port = port;
          records[index].ex_cycle = cycle;
          records[index].wb_cycle = cycle + longint'(uop.latency);
          records[index].alive = 1'b1;
          return;
        end
      end
      fail("model record table full");
    endfunction

    // Apply this cycle's kills to the model, the issue stages and the snapshot tags
    function void apply_kills(input bit kv, input bit km, input logic [3:0] kt, input bit fv,
                              input bit fh);
      logic [15:0] clear;
      int stage;
      clear = kv ? (16'd1 << kt) : 16'd0;
      for (int index = 0; index < RECORDS_N; index++) begin
        if (records[index].used && records[index].alive) begin
          if (is_killed(records[index].uop.mask, records[index].uop.hart, kv, km, kt, fv, fh)) begin
            records[index].alive = 1'b0;
            records[index].kill_cycle = cycle;
            stage = int'(cycle - records[index].ex_cycle);
            case (records[index].uop.kind)
              KIND_MUL: kill_stage_mul[stage]++;
              KIND_DIV: begin
                if (stage == 0) kill_stage_div[0]++;
                else if (cycle == records[index].wb_cycle) kill_stage_div[4]++;
                else if (cycle == records[index].wb_cycle - 1) kill_stage_div[3]++;
                else if (stage == 1) kill_stage_div[1]++;
                else kill_stage_div[2]++;
              end
              KIND_BRU: begin
                kill_stage_bru[stage]++;
                if (tag_state[records[index].uop.tag] == TAG_INFLIGHT)
                  free_tag(records[index].uop.tag);
              end
              default:  kill_stage_alu[stage]++;
            endcase
          end
          records[index].uop.mask &= ~clear;
        end
      end
      for (int port = 0; port < PORTS; port++) begin
        if (stage_rr[port].valid) begin
          if (is_killed(stage_rr[port].mask, stage_rr[port].hart, kv, km, kt, fv, fh)) begin
            stage_rr[port].valid = 1'b0;
            if (port == 1) free_tag(stage_rr[port].tag);
          end
          stage_rr[port].mask &= ~clear;
        end
      end
      // A resolved snapshot is free; a killed pending branch frees its own
      if (kv) free_tag(kt);
      for (int tag = 0; tag < TAGS_N; tag++) begin
        if (tag_state[tag] == TAG_PENDING && is_killed(
                tag_mask[tag], tag_hart[tag], kv, km, kt, fv, fh
            ))
          free_tag(4'(tag));
        if (fv && tag_hart[tag] == fh && tag_state[tag] == TAG_PENDING) free_tag(4'(tag));
        tag_mask[tag] &= ~clear;
      end
    endfunction

    // Compare the outputs of this cycle with the model
    function void check_outputs(input sample_t o);
      bit found[PORTS];
      record_t expect_rec[PORTS];
      bit exp_mul_wkup;
      logic [7:0] exp_mul_wkup_prd;
      bit exp_div_wkup;
      logic [7:0] exp_div_wkup_prd;
      bit exp_div_req;
      bit exp_div_busy;

      found = '{default: 1'b0};
      exp_mul_wkup = 1'b0;
      exp_mul_wkup_prd = '0;
      exp_div_wkup = 1'b0;
      exp_div_wkup_prd = '0;
      exp_div_req = 1'b0;
      exp_div_busy = 1'b0;
      for (int index = 0; index < RECORDS_N; index++) begin
        if (records[index].used) begin
          record_t rec;
          bit not_killed_before;
          rec = records[index];
          not_killed_before = rec.alive || (rec.kill_cycle >= cycle);
          if (rec.alive && rec.wb_cycle == cycle) begin
            if (found[rec.port]) fail($sformatf("two operations expected on P%0d", rec.port));
            found[rec.port] = 1'b1;
            expect_rec[rec.port] = rec;
          end
          if (rec.uop.kind == KIND_MUL && rec.alive && rec.uop.rd_we && rec.ex_cycle == cycle - 1) begin
            exp_mul_wkup = 1'b1;
            exp_mul_wkup_prd = rec.uop.prd;
          end
          if (rec.uop.kind == KIND_DIV && rec.kill_cycle != rec.ex_cycle) begin
            if (rec.alive && rec.uop.rd_we && rec.wb_cycle - 2 == cycle) begin
              exp_div_wkup = 1'b1;
              exp_div_wkup_prd = rec.uop.prd;
            end
            if (not_killed_before && rec.wb_cycle - 3 == cycle) exp_div_req = 1'b1;
            if (not_killed_before && cycle > rec.ex_cycle && cycle <= rec.wb_cycle - 4)
              exp_div_busy = 1'b1;
          end
        end
      end

      for (int port = 0; port < PORTS; port++) begin
        if (o.cmp_valid[port] != found[port]) begin
          fail($sformatf("P%0d completion %0d, expected %0d", port, o.cmp_valid[port], found[port]
               ));
        end else if (found[port]) begin
          uop_t uop;
          uop = expect_rec[port].uop;
          if (o.rob_id[port] != uop.rob_id || o.hart[port] != uop.hart)
            fail($sformatf("P%0d ROB ID or hart differs", port));
          if (o.wb_valid[port] != uop.rd_we)
            fail($sformatf(
                 "P%0d write-back valid %0d, expected %0d", port, o.wb_valid[port], uop.rd_we));
          else if (uop.rd_we && (o.wb_prd[port] != uop.prd || o.wb_data[port] != uop.data))
            fail($sformatf(
                 "P%0d kind %0d op %0d word %0d rs1 %h rs2 %h imm %h: data %h prd %0d, expected %h prd %0d",
                 port,
                 uop.kind,
                 uop.op,
                 uop.word,
                 uop.rs1,
                 uop.rs2,
                 uop.imm,
                 o.wb_data[port],
                 o.wb_prd[port],
                 uop.data,
                 uop.prd
                 ));
          else checked[uop.kind]++;
        end else if (o.wb_valid[port]) begin
          fail($sformatf("P%0d write-back without completion", port));
        end
      end

      // Branch resolution
      if (o.res_valid != found[1]) begin
        fail($sformatf("resolution valid %0d, expected %0d", o.res_valid, found[1]));
      end else if (found[1]) begin
        uop_t uop;
        uop = expect_rec[1].uop;
        resolutions++;
        if (uop.branch.mispredict) mispredicts++;
        if (uop.branch.mispredict) kind_wrong[uop.op]++;
        else kind_right[uop.op]++;
        if (uop.branch.narrowed) narrowed_targets++;
        if (o.res_mispredict != uop.branch.mispredict || o.res_tag != uop.tag ||
            o.res_hart != uop.hart || o.res_rob_id != uop.rob_id ||
            o.res_taken != uop.branch.taken || o.res_target != uop.branch.target ||
            o.res_bpq != uop.bpq || o.res_call != uop.call || o.res_ret != uop.ret ||
            o.res_kind != expected_kind(uop) ||
            o.res_redirect_pc != uop.branch.redirect)
          fail($sformatf(
               "branch op %0d rs1 %h rs2 %h imm %h pc %h rvc %0d pred %0d/%h: got misp %0d taken %0d target %h redirect %h kind %0d, expected misp %0d taken %0d target %h redirect %h kind %0d",
               uop.op,
               uop.rs1,
               uop.rs2,
               uop.imm,
               uop.pc,
               uop.rvc,
               uop.pred_taken,
               uop.pred_target,
               o.res_mispredict,
               o.res_taken,
               o.res_target,
               o.res_redirect_pc,
               o.res_kind,
               uop.branch.mispredict,
               uop.branch.taken,
               uop.branch.target,
               uop.branch.redirect,
               expected_kind(uop)
               ));
      end

      // Slot requests, wakeups and busy
      if (o.mul_wkup_valid != exp_mul_wkup || (exp_mul_wkup && o.mul_wkup_prd != exp_mul_wkup_prd))
        fail($sformatf("multiply wakeup %0d, expected %0d", o.mul_wkup_valid, exp_mul_wkup));
      if (o.div_wb_req != exp_div_req)
        fail($sformatf("div_wb_req_o %0d, expected %0d", o.div_wb_req, exp_div_req));
      if (o.div_wkup_valid != exp_div_wkup || (exp_div_wkup && o.div_wkup_prd != exp_div_wkup_prd))
        fail($sformatf("divide wakeup %0d, expected %0d", o.div_wkup_valid, exp_div_wkup));
      if (o.div_busy != exp_div_busy)
        fail($sformatf("div_busy_o %0d, expected %0d", o.div_busy, exp_div_busy));
      if (exp_mul_wkup || exp_div_wkup) wakeups_checked++;
      if (exp_div_req) slot_requests_checked++;
      if (exp_div_busy) busy_cycles_checked++;
    endfunction

    // Retire records whose write-back cycle has passed
    function void retire();
      for (int index = 0; index < RECORDS_N; index++) begin
        if (records[index].used && records[index].wb_cycle <= cycle) begin
          if (!records[index].alive) killed[records[index].uop.kind]++;
          records[index].used = 1'b0;
        end
      end
    endfunction

    // Allocate snapshot tags to branches that rename would have seen
    function void allocate_tags();
      int owned;
      int tag;
      for (int hart = 0; hart < HARTS_N; hart++) begin
        owned = 0;
        for (int index = 0; index < TAGS_N; index++)
        if (tag_state[index] != TAG_FREE && tag_hart[index] == hart) owned++;
        if (owned < HART_TAG_CAP && chance(50)) begin
          tag = rnd(TAGS_N);
          for (int probe = 0; probe < TAGS_N; probe++) begin
            if (tag_state[(tag+probe)%TAGS_N] == TAG_FREE) begin
              tag = (tag + probe) % TAGS_N;
              tag_mask[tag] = rnd_mask(bit'(hart));
              tag_hart[tag] = bit'(hart);
              tag_state[tag] = TAG_PENDING;
              break;
            end
          end
        end
      end
    endfunction

    // Select the operations that reach EX two cycles later, obeying the slot and busy rules
    function void select_ops(input sample_t o);
      uop_t chosen[PORTS];
      bit p0_alu_ok;
      bit p2_alu_ok;
      bit div_ok;
      int pending_n;
      int pick;
      uop_t given;
      p0_alu_ok = !(stage_ex[0].valid && stage_ex[0].kind == KIND_MUL);
      p2_alu_ok = !o.div_wb_req;
      div_ok = !o.div_busy && !div_sel_rr && !div_sel_ex;

      if (issue_on) begin
        // P0
        if (directed_mul.size() != 0 && chance(60)) begin
          chosen[0] = new_mul(1'b1, directed_mul.pop_front());
        end else if (chance(85)) begin
          if (chance(30) || !p0_alu_ok) chosen[0] = new_mul(1'b0, given);
          else chosen[0] = new_alu();
        end

        // P1
        pending_n = 0;
        for (int tag = 0; tag < TAGS_N; tag++) if (tag_state[tag] == TAG_PENDING) pending_n++;
        if (pending_n != 0 && chance(70)) begin
          pick = rnd(pending_n);
          for (int tag = 0; tag < TAGS_N; tag++) begin
            if (tag_state[tag] == TAG_PENDING) begin
              if (pick == 0) begin
                chosen[1] = new_branch(tag);
                tag_state[tag] = TAG_INFLIGHT;
              end
              pick--;
            end
          end
        end

        // P2
        if (div_ok && (directed_div.size() != 0 || chance(70))) begin
          if (directed_div.size() != 0) chosen[2] = new_div(1'b1, directed_div.pop_front());
          else chosen[2] = new_div(1'b0, given);
        end else if (p2_alu_ok && chance(85)) begin
          chosen[2] = new_alu();
        end

        // P3
        if (chance(85)) chosen[3] = new_alu();
      end

      div_sel_ex = div_sel_rr;
      div_sel_rr = chosen[2].valid && chosen[2].kind == KIND_DIV;
      stage_ex   = stage_rr;
      stage_rr   = chosen;
    endfunction


    // Branch kind for the predictor: jumps by their call and return hints, a call first
    function bit [1:0] expected_kind(input uop_t uop);
      if (uop.op != OP_BR_JAL && uop.op != OP_BR_JALR) return BR_KIND_COND;
      if (uop.call) return BR_KIND_CALL;
      if (uop.ret) return BR_KIND_RET;
      return BR_KIND_JUMP;
    endfunction

    // Model one cycle from the sampled outputs, then select the next operations
    function void cycle_end(input sample_t o);
      if (cycle % 10000 == 0)
        $display(
            "jc_ex_tb: cycle %0d: %0d ALU, %0d branch, %0d multiply, %0d divide checked, %0d errors",
            cycle,
            checked[KIND_ALU],
            checked[KIND_BRU],
            checked[KIND_MUL],
            checked[KIND_DIV],
            errors
        );
      if (o.flush_valid) begin
        flushes++;
        for (int tag = 0; tag < TAGS_N; tag++)
        if (tag_hart[tag] == o.flush_hart) tag_state[tag] = TAG_FREE;
      end
      for (int port = 0; port < PORTS; port++)
      if (stage_ex[port].valid) add_record(port, stage_ex[port]);
      apply_kills(o.brk_valid, o.brk_mispredict, o.brk_tag, o.flush_valid, o.flush_hart);
      check_outputs(o);
      retire();
      allocate_tags();
      select_ops(o);
    endfunction

    // Forget everything in flight, as a reset does
    function void clear();
      for (int index = 0; index < RECORDS_N; index++) records[index] = no_record();
      for (int tag = 0; tag < TAGS_N; tag++) begin
        tag_state[tag] = TAG_FREE;
        tag_mask[tag]  = '0;
        tag_hart[tag]  = 1'b0;
      end
      for (int port = 0; port < PORTS; port++) begin
        stage_rr[port] = no_uop();
        stage_ex[port] = no_uop();
      end
      div_sel_rr = 1'b0;
      div_sel_ex = 1'b0;
    endfunction

    // True while an operation is in flight or selected
    function bit pending();
      for (int index = 0; index < RECORDS_N; index++) if (records[index].used) return 1'b1;
      for (int port = 0; port < PORTS; port++)
      if (stage_rr[port].valid || stage_ex[port].valid) return 1'b1;
      return 1'b0;
    endfunction

    function void summary();
      $display(
          "jc_ex_tb: killed and never written back: %0d ALU, %0d branch, %0d multiply, %0d divide",
          killed[KIND_ALU], killed[KIND_BRU], killed[KIND_MUL], killed[KIND_DIV]);
      $display("jc_ex_tb: multiply kills in M1 %0d, M2 %0d, M3 %0d, write-back %0d",
               kill_stage_mul[0], kill_stage_mul[1], kill_stage_mul[2], kill_stage_mul[3]);
      $display("jc_ex_tb: divide kills in EX %0d, SETUP %0d, ITER %0d, FINAL %0d, write-back %0d",
               kill_stage_div[0], kill_stage_div[1], kill_stage_div[2], kill_stage_div[3],
               kill_stage_div[4]);
      $display(
          "jc_ex_tb: ALU kills in EX %0d, write-back %0d; branch kills in EX %0d, write-back %0d",
          kill_stage_alu[0], kill_stage_alu[1], kill_stage_bru[0], kill_stage_bru[1]);
      $display(
          "jc_ex_tb: %0d resolutions (%0d mispredicted), %0d flushes, %0d resets, %0d wakeup, %0d slot request and %0d busy cycles checked",
          resolutions, mispredicts, flushes, resets, wakeups_checked, slot_requests_checked,
          busy_cycles_checked);

      $display(
          "jc_ex_tb: resolutions right/mispredicted: EQ %0d/%0d, NE %0d/%0d, LT %0d/%0d, GE %0d/%0d, LTU %0d/%0d, GEU %0d/%0d, JAL %0d/%0d, JALR %0d/%0d; %0d targets outside the PC range",
          kind_right[OP_BR_EQ], kind_wrong[OP_BR_EQ], kind_right[OP_BR_NE], kind_wrong[OP_BR_NE],
          kind_right[OP_BR_LT], kind_wrong[OP_BR_LT], kind_right[OP_BR_GE], kind_wrong[OP_BR_GE],
          kind_right[OP_BR_LTU], kind_wrong[OP_BR_LTU], kind_right[OP_BR_GEU],
          kind_wrong[OP_BR_GEU], kind_right[OP_BR_JAL], kind_wrong[OP_BR_JAL],
          kind_right[OP_BR_JALR], kind_wrong[OP_BR_JALR], narrowed_targets);

      // Every branch kind must have resolved both ways
      foreach (BRANCH_OPS[index])
      if (kind_right[BRANCH_OPS[index]] == 0 || kind_wrong[BRANCH_OPS[index]] == 0)
        fail($sformatf("branch op %0d not seen both predicted and mispredicted", BRANCH_OPS[index]
             ));
      if (narrowed_targets == 0) fail("no branch target outside the PC range");

      // The random phase must have reached every stage with a kill
      for (int stage = 0; stage < 4; stage++)
      if (kill_stage_mul[stage] == 0) fail($sformatf("no multiply killed in stage %0d", stage));
      for (int stage = 0; stage < 5; stage++)
      if (kill_stage_div[stage] == 0) fail($sformatf("no divide killed in phase %0d", stage));
      for (int stage = 0; stage < 2; stage++)
      if (kill_stage_alu[stage] == 0 || kill_stage_bru[stage] == 0)
        fail($sformatf("no ALU or branch killed in stage %0d", stage));
    endfunction

    function int passed();
      return checked[KIND_ALU] + checked[KIND_BRU] + checked[KIND_MUL] + checked[KIND_DIV] +
          killed[KIND_ALU] + killed[KIND_BRU] + killed[KIND_MUL] + killed[KIND_DIV];
    endfunction
  endclass

endpackage
