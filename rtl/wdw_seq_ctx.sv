module wdw_seq_ctx
  import wdw_pkg::*;
  import wdw_prog_pkg::*;
#(
    parameter logic [SLOT_W-1:0] SLOT           = '0,
    parameter bit                WDW_HAS_4096   = 1'b1,
    parameter bit                WDW_HAS_X25519 = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // scheduler
    input  logic    i_start,
    input  job_t    i_job,
    input  logic    i_run,
    input  logic    i_stop,
    input  logic    i_retire,
    output logic    o_resident,
    output logic    o_done,
    output status_e o_status,
    output logic    o_ready,
    output logic    o_last,
    output logic    o_final,
    output logic    o_wants_run,
    output logic    o_unfinished,
    input  logic    i_parked,
    // a macro-instruction of this context waits in the core's register
    input  logic    i_mac_pending,
    // done flag of the context of the same bank in the other segment pair
    input  logic    i_peer_done,
    output logic [NUM_SEGS-1:0] o_seg_mask,
    output cls_e    o_cls,

    // instruction fetch
    output logic              o_fetch_req,
    output logic   [PC_W-1:0] o_fetch_pc,
    input  logic              i_fetch_grant,
    input  instr_t            i_fetch_word,

    // engine, through the core
    input  logic    i_owner_run,
    input  logic    i_engine_quiet,
    input  logic    i_drained,
    input  logic    i_mac_take,
    output logic    o_mac_valid,
    output mac_op_t o_mac_op,

    // request ports
    output logic     o_ld_valid,
    output ld_req_t  o_ld,
    input  logic     i_ld_grant,
    output logic     o_rev_valid,
    output rev_req_t o_rev,
    input  logic     i_rev_grant,
    output logic     o_key_valid,
    output key_req_t o_key,
    input  logic     i_key_grant,

    // completions
    input logic                i_ld_done_valid,
    input logic    [VAR_W-1:0] i_ld_done_dst,
    input logic                i_ld_done_fail,
    input logic                i_key_done_valid,
    input logic                i_rev_done_valid,
    input logic                i_rev_done_flag,
    input status_e             i_rev_done_status,

    // bit stream
    input logic              i_bits_valid,
    input logic [WORD_W-1:0] i_bits_data,
    input logic              i_bits_last,

    // context save and load
    input  logic                           i_hold,
    output logic                           o_parked,
    output logic                           o_quiet,
    output ctx_regs_t                      o_regs,
    output bits_regs_t                     o_buffer_regs,
    input  logic                           i_load,
    input  ctx_regs_t                      i_load_regs,
    input  bits_regs_t                     i_load_buffer_regs,
    input  logic                           i_save_rd_en,
    input  logic       [BUFFER_ADDR_W-1:0] i_save_rd_addr,
    output logic       [             63:0] o_save_rd_data,
    input  logic                           i_load_wr_en,
    input  logic       [BUFFER_ADDR_W-1:0] i_load_wr_addr,
    input  logic       [             63:0] i_load_wr_data
);

  localparam int unsigned NUM_VARS = 2 ** VAR_W;
  localparam int unsigned OUTSTANDING_W = 3;
  localparam int unsigned KEY_QUEUE = 4;
  localparam int unsigned BIT_WORDS = BUFFER_ENTRIES;
  localparam int unsigned BIT_POS_W = 12;

  logic                        resident_r;
  job_t                        job_r;
  logic                        done_r;
  status_e                     status_r;
  logic                        ended_r;
  status_e                     end_status_r;
  logic                        failed_r;
  status_e                     fail_status_r;
  logic                        last_r;
  logic                        final_r;
  logic                        sig_check_r;

  // program state
  logic    [         PC_W-1:0] pc_r;
  instr_t                      ir_r;
  logic                        ir_valid_r;
  logic    [ LOOP_DEPTH_W-1:0] loop_sp_r;
  logic    [         PC_W-1:0] loop_start_r    [LOOP_DEPTH];
  logic    [      COUNT_W-1:0] loop_count_r    [LOOP_DEPTH];
  logic    [ CALL_DEPTH_W-1:0] call_sp_r;
  logic    [         PC_W-1:0] call_return_r   [CALL_DEPTH];

  // bit register
  logic    [              4:0] bitreg_r;
  logic                        prev_bit_r;
  logic                        bit_public_r;
  logic    [      COUNT_W-1:0] bit_step_r;
  logic    [      COUNT_W-1:0] windows_r;
  logic    [      COUNT_W-1:0] skip_r;
  logic    [              2:0] first_r;
  logic    [      COUNT_W-1:0] const_pos_r;

  // scoreboard
  logic    [     NUM_VARS-1:0] pending_r;
  logic    [OUTSTANDING_W-1:0] ld_count_r;
  logic    [OUTSTANDING_W-1:0] rev_count_r;
  logic    [OUTSTANDING_W-1:0] key_count_r;
  logic    [        VAR_W-1:0] key_var_r       [ KEY_QUEUE];
  logic    [    KEY_QUEUE-1:0] key_has_var_r;
  logic    [    KEY_QUEUE-1:0] key_store_r;
  logic    [OUTSTANDING_W-1:0] store_count_r;
  logic    [              1:0] key_head_r;
  logic    [              1:0] key_tail_r;
  logic                        flag_r;
  logic                        pair_open_r;
  logic                        fwd_open_r;
  logic                        output_r;


  // decode
  logic                        loop_top;
  logic                        call_top;
  logic                        stopping;
  logic                        halted;
  logic                        active;
  logic                        parity;
  logic    [        VAR_W-1:0] dst;
  logic    [        VAR_W-1:0] src_a;
  logic    [        VAR_W-1:0] src_b;
  logic                        bit_value;
  logic                        pred_skip;
  logic                        mac_operands;
  logic                        reads_bank;
  logic                        bit_available;
  logic                        operands_ready;
  logic                        go;
  logic    [         PC_W-1:0] pc_nxt;
  logic    [      COUNT_W-1:0] count_value;
  logic                        outstanding;
  logic    [    GRANULE_W-1:0] key_handle;
  logic    [       ADDR_W-1:0] field_offset;
  logic                        bits_instr_done;
  logic                        bits_clear;
  logic    [      COUNT_W-1:0] bits_count;
  logic    [      COUNT_W-1:0] exp_length;
  logic    [      COUNT_W-1:0] stream_length;
  logic    [   COUNT_W+18-1:0] window_product;
  logic    [      COUNT_W-1:0] window_count;
  logic    [         PC_W-1:0] start_pc;
  logic                        shift_bit;
  logic                        skip_one;
  logic                        new_bit;
  logic                        cur_bit;
  logic    [      BIT_POS_W:0] rd_pos;
  logic                        key_push;
  logic                        key_pop;
  logic                        output_op;

  // A stop or failure waits while the blinding pair is half written, so the key store always
  // holds a whole pair. It also waits for the load of a stream that the reverse converter has
  // taken, because the converter starts a stream only for a waiting load and the job would
  // otherwise never see that request end. Once the conversion of the output is issued the job's
  // status is fixed, so a stop is ignored and only a failure of the output write stops it.
  assign stopping = failed_r || (i_stop && !ended_r && !output_r);
  assign halted   = stopping && !pair_open_r && !fwd_open_r;

  // rsa crt halves
  logic      crt_job;
  logic      crt_q;
  key_comp_e comp;
  logic      sign_input;
  logic      rev_operands;
  // a held context takes no step, so its registers stay as they were saved
  assign active = resident_r && !done_r && !ended_r && !halted && !i_hold;
  assign outstanding = (ld_count_r != '0) || (rev_count_r != '0) || (key_count_r != '0);

  // loop parity renames the two ladder point sets
  assign loop_top = loop_sp_r[1];
  assign call_top = call_sp_r[1];
  assign parity = (loop_sp_r != '0) && loop_count_r[loop_top][0];

  function automatic logic [VAR_W-1:0] rename(logic [VAR_W-1:0] index, logic enable);
    logic [VAR_W-1:0] renamed;
    if (enable && index[VAR_W-1:4] == 3'b001) renamed = index ^ VAR_W'(8);
    else renamed = index;
    return renamed;
  endfunction

  assign dst   = rename(ir_r.dst, ir_r.pingpong && parity);
  assign src_a = rename(ir_r.src_a, ir_r.pingpong && parity);
  assign src_b = rename(ir_r.src_b, ir_r.pingpong && parity);

  always_comb begin
    case (ir_r.bitsel)
      BS_CUR:  bit_value = bitreg_r[0];
      BS_XOR:  bit_value = bitreg_r[0] ^ prev_bit_r;
      BS_PREV: bit_value = prev_bit_r;
      default: bit_value = 1'b0;
    endcase
  end

  // a skipped predicated macro needs a public bit
  assign pred_skip = ir_r.pred && bit_public_r && !bitreg_r[0];

  // Macro-instructions also wait for every request that may still read the bank, so a later
  // write never overtakes a conversion or a key store.
  always_comb begin
    mac_operands = !pending_r[dst] && !pending_r[src_a] && !pending_r[src_b]
        && !pending_r[VAR_N] && !pending_r[VAR_MMK];
    if (ir_r.sub == MO_TSEL) mac_operands = (pending_r == '0);
    if (rev_count_r != '0 || store_count_r != '0) mac_operands = 1'b0;
  end

  always_comb begin
    case (rev_op_e'(ir_r.sub))
      RV_STORE, RV_TO_FWD, RV_ZERO_TEST, RV_COMPARE, RV_MOD_N, RV_BLIND, RV_GARNER:
      reads_bank = 1'b1;
      default: reads_bank = 1'b0;
    endcase
  end


  always_comb begin
    case (ir_r.kind)
      IK_MAC:  operands_ready = mac_operands || pred_skip;
      IK_KEY:  operands_ready = (ir_r.sub[1:0] != KR_STORE) || !pending_r[src_a];
      IK_REV:  operands_ready = rev_operands && !(output_op && output_r && rev_count_r != '0);
      IK_BITS: operands_ready = (ir_r.sub != BSRC_BUFFER) || bit_available;
      IK_FAIL: operands_ready = (rev_count_r == '0);
      IK_JUMP: operands_ready = (ir_r.sub != JC_ZERO) || (rev_count_r == '0);
      default: operands_ready = 1'b1;
    endcase
  end

  // loop counts come from the class and the descriptor only
  always_comb begin
    case (count_e'(ir_r.sub))
      CNT_CLS_BITS:    count_value = COUNT_W'(cls_bytes(job_r.cls) * 8);
      CNT_CLS_B16:     count_value = COUNT_W'(cls_bytes(job_r.cls) >> 1);
      CNT_EXP_BITS:    count_value = job_r.exp_bits[COUNT_W-1:0];
      CNT_WINDOWS:     count_value = windows_r - 1'b1;
      CNT_CLS_BITS_64: count_value = COUNT_W'(cls_bytes(job_r.cls) * 8 + 64);
      default:         count_value = ir_r.imm[COUNT_W-1:0];
    endcase
  end

  always_comb begin
    case (ir_r.key)
      KS_SYS_P: begin
        if (job_r.op == OP_X25519) key_handle = GRANULE_W'(95);
        else if (job_r.cls == CLS_384) key_handle = GRANULE_W'(91);
        else key_handle = GRANULE_W'(89);
      end
      KS_SYS_N: key_handle = (job_r.cls == CLS_384) ? GRANULE_W'(93) : GRANULE_W'(90);
      default:  key_handle = job_r.key_handle;
    endcase
  end

  assign field_offset = ADDR_W'(13'(ir_r.field) * 13'(cls_bytes(job_r.cls)));

  // The q half of a split RSA_CRT job runs in the contexts of segment 2, and a C4096 one names
  // its q half with KS_OTHER. The program names the p components, which this maps to the q ones.
  assign crt_job = (job_r.op == OP_RSA_SIGN) ||
      (job_r.op == OP_KEY_SETUP && key_type_e'(job_r.flags[7:4]) == KT_RSA_CRT);
  assign crt_q = crt_job && (SLOT[2] ^ (ir_r.key == KS_OTHER));

  always_comb begin
    comp = ir_r.comp;
    if (crt_q) begin
      case (ir_r.comp)
        KC_P:    comp = KC_Q;
        KC_Q:    comp = KC_P;
        KC_DP:   comp = KC_DQ;
        KC_DQ:   comp = KC_DP;
        default: ;
      endcase
    end
  end

  // An output conversion waits for the one before it, so a write error stops the job before
  // its next field is written.
  assign output_op = (ir_r.kind == IK_REV) && (rev_op_e'(ir_r.sub) inside {RV_STORE, RV_GARNER});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_retire || i_start || i_load) output_r <= 1'b0;
    else if (i_rev_grant && output_op) output_r <= 1'b1;
  end

  // a peer request reads the other half's result once that half has ended
  assign rev_operands = (ir_r.sub == RV_PEER_TO_FWD) ? i_peer_done : !reads_bank || !pending_r[src_a];

  // the message of a sign is a whole-class operand, and its range check runs in the whole class
  assign sign_input = (job_r.op == OP_RSA_SIGN) && (ir_r.sub[1:0] == LS_INPUT);

  // macro-instruction
  always_comb begin
    o_mac_op = '0;
    o_mac_op.op = mac_opcode_e'(ir_r.sub);
    o_mac_op.dst = dst;
    o_mac_op.src_a = src_a;
    o_mac_op.src_b = src_b;
    o_mac_op.imm = ir_r.imm_window ? {11'd0, bitreg_r} : ir_r.imm;
    o_mac_op.bit_value = bit_value;
  end

  assign o_mac_valid = active && ir_valid_r && ir_r.kind == IK_MAC && i_owner_run && mac_operands
      && !pred_skip;

  // loads
  always_comb begin
    o_ld = '0;
    o_ld.slot = SLOT;
    o_ld.gen = job_r.gen;
    o_ld.cls = (sign_input && ir_r.to_bits) ? crt_whole(job_r.cls) : job_r.cls;
    o_ld.seg_mask = job_r.seg_mask;
    o_ld.dst = dst;
    o_ld.src = ld_src_e'(ir_r.sub[1:0]);
    o_ld.little_endian = (job_r.op == OP_X25519);
    o_ld.addr = job_r.in_addr + field_offset;
    if (ir_r.sub[1:0] == LS_REV) o_ld.nbytes = '0;
    else if (ir_r.imm != '0) o_ld.nbytes = ir_r.imm;
    else if (sign_input) o_ld.nbytes = DMA_LEN_W'(cls_bytes(crt_whole(job_r.cls)));
    else o_ld.nbytes = DMA_LEN_W'(cls_bytes(job_r.cls));
    o_ld.rid = job_r.rid;
    o_ld.check = ir_r.check;
    o_ld.check_key = key_handle;
    o_ld.check_comp = comp;
    o_ld.to_bits = ir_r.to_bits;
  end

  // a macro-instruction that the drain parked never runs once the job stops, so the stream load
  // of a stopping job waits only for the engine to leave the bank
  assign o_ld_valid = active && ir_valid_r && ir_r.kind == IK_LD
      && (i_engine_quiet || (fwd_open_r && stopping && i_drained)) && (ld_count_r != '1);

  // reverse converter
  always_comb begin
    o_rev = '0;
    o_rev.op = rev_op_e'(ir_r.sub);
    o_rev.slot = SLOT;
    o_rev.gen = job_r.gen;
    o_rev.cls = job_r.cls;
    o_rev.seg_mask = job_r.seg_mask;
    o_rev.src = src_a;
    o_rev.addr = job_r.out_addr + field_offset;
    o_rev.rid = job_r.rid;
    o_rev.little_endian = (job_r.op == OP_X25519);
    o_rev.key = key_handle;
    o_rev.comp = comp;
  end

  assign o_rev_valid = active && ir_valid_r && ir_r.kind == IK_REV && operands_ready
      && (i_engine_quiet || !reads_bank) && (rev_count_r != '1);

  // key store
  always_comb begin
    o_key = '0;
    o_key.op = key_req_op_e'(ir_r.sub[1:0]);
    o_key.slot = SLOT;
    o_key.gen = job_r.gen;
    o_key.cls = job_r.cls;
    o_key.seg_mask = job_r.seg_mask;
    o_key.handle = key_handle;
    o_key.half = crt_q;
    o_key.vec = key_vec_e'(ir_r.imm[2:0]);
    o_key.comp = comp;
    o_key.var_index = (ir_r.sub[1:0] == KR_STORE) ? src_a : dst;
  end

  assign o_key_valid = active && ir_valid_r && ir_r.kind == IK_KEY && operands_ready
      && (i_engine_quiet || ir_r.sub[1:0] == KR_BITS) && (key_count_r != 3'(KEY_QUEUE));

  // one bit per cycle from the buffer or the constant table
  assign shift_bit = active && ir_valid_r && ir_r.kind == IK_BITS && bits_count != '0
      && (ir_r.sub == BSRC_CONST || (ir_r.sub == BSRC_BUFFER && bit_available));
  // X25519 clamp by stream position: bits 255, 2, 1 and 0 cleared, bit 254 set
  always_comb begin
    if (ir_r.sub == BSRC_CONST) begin
      new_bit = const_exp_bit(job_r.cls, const_exp_e'(ir_r.imm[4:3]), const_pos_r[8:0]);
    end else if (ir_r.imm[3]) begin
      if (rd_pos == (BIT_POS_W + 1)'(1)) new_bit = 1'b1;
      else if (rd_pos == '0 || rd_pos >= (BIT_POS_W + 1)'(253)) new_bit = 1'b0;
      else new_bit = cur_bit;
    end else begin
      new_bit = cur_bit;
    end
  end
  always_comb begin
    case (bits_count_e'(ir_r.field))
      BC_SKIP:  bits_count = skip_r;
      BC_FIRST: bits_count = COUNT_W'(first_r);
      default:  bits_count = COUNT_W'(ir_r.imm[2:0]);
    endcase
  end

  assign bits_instr_done = (ir_r.sub == BSRC_RESET) || (bit_step_r + 1'b1 >= bits_count);

  // A one among the leading bits skipped before the first window means the exponent is at or
  // above 2^length, which the job reports as RANGE.
  assign skip_one = shift_bit && ir_r.sub == BSRC_BUFFER && bits_count_e'(ir_r.field) == BC_SKIP
      && new_bit;

  // Exponent windows are 5 bits with a shorter first one. ceil(length / 5) comes from a
  // reciprocal multiply.
  always_comb begin
    case (i_job.op)
      OP_RSA_PUB: exp_length = COUNT_W'(RSA_E_BITS);
      OP_RSA_SIGN: exp_length = COUNT_W'(cls_bytes(i_job.cls) * 8);
      default: exp_length = i_job.exp_bits[COUNT_W-1:0];
    endcase
  end
  assign stream_length = (i_job.op == OP_RSA_PUB) ? COUNT_W'(RSA_E_BITS) : COUNT_W'(cls_bytes(
      i_job.cls
  ) * 8);
  assign window_product = (COUNT_W + 18)'(exp_length + 3'd4) * (COUNT_W + 18)'(WINDOW_RECIPROCAL);
  assign window_count = COUNT_W'(window_product >> WINDOW_SHIFT);
  assign start_pc = job_entry_pc(
      i_job.op, i_job.cls, key_type_e'(i_job.flags[7:4]), WDW_HAS_4096, WDW_HAS_X25519
  );

  always_comb begin
    go = 1'b0;
    if (active && ir_valid_r) begin
      case (ir_r.kind)
        IK_MAC: go = pred_skip || (o_mac_valid && i_mac_take);
        IK_LD: go = i_ld_grant;
        IK_REV: go = i_rev_grant;
        IK_KEY: go = i_key_grant;
        IK_BITS:
        go = (ir_r.sub == BSRC_RESET) || (bits_count == '0) || (shift_bit && bits_instr_done);
        IK_LOOP: go = (loop_sp_r != LOOP_DEPTH_W'(LOOP_DEPTH));
        IK_CALL: go = (call_sp_r != CALL_DEPTH_W'(CALL_DEPTH));
        IK_FAIL, IK_JUMP: go = operands_ready;
        // The job ends only once the engine has taken its last macro-instruction, so the drain
        // that follows never waits for an MM and then that instruction.
        IK_END: go = !i_parked && !i_mac_pending;
        default: go = 1'b1;
      endcase
    end
  end

  always_comb begin
    pc_nxt = pc_r + 1'b1;
    case (ir_r.kind)
      IK_NEXT: begin
        if (loop_count_r[loop_top] != COUNT_W'(1)) pc_nxt = loop_start_r[loop_top];
      end
      IK_LOOP: if (count_value == '0) pc_nxt = ir_r.imm[PC_W-1:0];
      IK_CALL: pc_nxt = ir_r.imm[PC_W-1:0];
      IK_RET:  pc_nxt = call_return_r[call_top];
      IK_JUMP: begin
        if (ir_r.sub == JC_ALWAYS) pc_nxt = ir_r.imm[PC_W-1:0];
        else if (ir_r.sub == JC_KEY_IN_BUFFER && job_r.flags[FLAG_KEY_IN_BUFFER])
          pc_nxt = ir_r.imm[PC_W-1:0];
        else if (ir_r.sub == JC_CRT_Q && crt_job && SLOT[2]) pc_nxt = ir_r.imm[PC_W-1:0];
        else if (ir_r.sub == JC_ZERO && flag_r) pc_nxt = ir_r.imm[PC_W-1:0];
      end
      default: ;
    endcase
  end

  assign o_fetch_req = active && !ir_valid_r;
  assign o_fetch_pc  = pc_r;

  // job and program
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_retire) begin
      resident_r    <= 1'b0;
      job_r         <= '0;
      done_r        <= 1'b0;
      status_r      <= ST_OK;
      ended_r       <= 1'b0;
      end_status_r  <= ST_OK;
      failed_r      <= 1'b0;
      fail_status_r <= ST_OK;
      last_r        <= 1'b0;
      final_r       <= 1'b0;
      sig_check_r   <= 1'b0;
      pc_r          <= '0;
      ir_r          <= NOP;
      ir_valid_r    <= 1'b0;
      loop_sp_r     <= '0;
      call_sp_r     <= '0;
      bitreg_r      <= '0;
      prev_bit_r    <= 1'b0;
      bit_public_r  <= 1'b0;
      bit_step_r    <= '0;
      const_pos_r   <= '0;
      flag_r        <= 1'b0;
      pair_open_r   <= 1'b0;
      fwd_open_r    <= 1'b0;
      windows_r     <= '0;
      skip_r        <= '0;
      first_r       <= '0;
      for (int level = 0; level < LOOP_DEPTH; level++) begin
        loop_start_r[level] <= '0;
        loop_count_r[level] <= '0;
      end
      for (int level = 0; level < CALL_DEPTH; level++) call_return_r[level] <= '0;
    end else if (i_start) begin
      resident_r   <= 1'b1;
      job_r        <= i_job;
      done_r       <= 1'b0;
      ended_r      <= 1'b0;
      failed_r     <= 1'b0;
      last_r       <= 1'b0;
      final_r      <= 1'b0;
      sig_check_r  <= 1'b0;
      pc_r         <= start_pc;
      ir_valid_r   <= 1'b0;
      loop_sp_r    <= '0;
      call_sp_r    <= '0;
      bitreg_r     <= '0;
      prev_bit_r   <= 1'b0;
      bit_public_r <= 1'b0;
      bit_step_r   <= '0;
      const_pos_r  <= '0;
      flag_r       <= 1'b0;
      pair_open_r  <= 1'b0;
      fwd_open_r   <= 1'b0;
      windows_r    <= window_count;
      skip_r       <= stream_length - exp_length;
      first_r      <= 3'(exp_length - 3'd5 * (window_count - 1'b1));
    end else if (i_load) begin
      resident_r    <= 1'b1;
      job_r         <= i_load_regs.job;
      done_r        <= 1'b0;
      status_r      <= ST_OK;
      ended_r       <= i_load_regs.status.ended;
      end_status_r  <= i_load_regs.status.end_status;
      failed_r      <= i_load_regs.status.failed;
      fail_status_r <= i_load_regs.status.fail_status;
      last_r        <= i_load_regs.status.last;
      final_r       <= i_load_regs.status.final_mark;
      sig_check_r   <= i_load_regs.status.sig_check;
      flag_r        <= i_load_regs.status.flag;
      pair_open_r   <= i_load_regs.status.pair_open;
      pc_r          <= i_load_regs.flow.pc;
      ir_valid_r    <= 1'b0;
      loop_sp_r     <= i_load_regs.flow.loop_sp;
      call_sp_r     <= i_load_regs.flow.call_sp;
      for (int level = 0; level < LOOP_DEPTH; level++) begin
        loop_start_r[level] <= i_load_regs.flow.loop_start[level];
        loop_count_r[level] <= i_load_regs.flow.loop_count[level];
      end
      for (int level = 0; level < CALL_DEPTH; level++) begin
        call_return_r[level] <= i_load_regs.flow.call_return[level];
      end
      bitreg_r     <= i_load_regs.bitreg.bitreg;
      prev_bit_r   <= i_load_regs.bitreg.prev_bit;
      bit_public_r <= i_load_regs.bitreg.bit_public;
      bit_step_r   <= i_load_regs.bitreg.bit_step;
      windows_r    <= i_load_regs.bitreg.windows;
      skip_r       <= i_load_regs.bitreg.skip;
      first_r      <= i_load_regs.bitreg.first;
      const_pos_r  <= i_load_regs.bitreg.const_pos;
    end else begin
      if (i_fetch_grant) begin
        ir_r       <= i_fetch_word;
        ir_valid_r <= 1'b1;
      end

      // a stream request stays open until the load that takes its words is issued
      if (i_rev_grant && rev_op_e'(ir_r.sub) inside {RV_M1_MOD_N, RV_TO_FWD, RV_KEY_TO_FWD, RV_MOD_N,
                                                      RV_PEER_TO_FWD}) begin
        fwd_open_r <= 1'b1;
      end else if (i_ld_grant && ld_src_e'(ir_r.sub[1:0]) == LS_REV) begin
        fwd_open_r <= 1'b0;
      end

      // a signature component outside [1, n - 1] makes the signature invalid
      if (i_ld_grant && ir_r.check != CHK_NONE) sig_check_r <= ir_r.sub[LD_SIG_BIT];

      if (go) begin
        ir_valid_r <= 1'b0;
        pc_r       <= pc_nxt;
        case (ir_r.kind)
          IK_MAC: begin
            if (ir_r.last && !pred_skip) begin
              last_r  <= 1'b1;
              final_r <= 1'b1;
            end
          end
          IK_KEY: begin
            if (ir_r.sub[1:0] == KR_STORE && ir_r.imm[2:0] == KV_BLIND_A) pair_open_r <= 1'b1;
            if (ir_r.sub[1:0] == KR_STORE && ir_r.imm[2:0] == KV_BLIND_B) pair_open_r <= 1'b0;
          end
          IK_LOOP: begin
            if (count_value != '0) begin
              loop_start_r[loop_sp_r[0]] <= pc_r + 1'b1;
              loop_count_r[loop_sp_r[0]] <= count_value;
              loop_sp_r                  <= loop_sp_r + 1'b1;
            end
          end
          IK_NEXT: begin
            if (loop_count_r[loop_top] == COUNT_W'(1)) loop_sp_r <= loop_sp_r - 1'b1;
            else loop_count_r[loop_top] <= loop_count_r[loop_top] - 1'b1;
          end
          IK_CALL: begin
            call_return_r[call_sp_r[0]] <= pc_r + 1'b1;
            call_sp_r                   <= call_sp_r + 1'b1;
          end
          IK_RET:  call_sp_r <= call_sp_r - 1'b1;
          IK_FAIL: begin
            if (flag_r == ir_r.sub[0] && !failed_r) begin
              failed_r      <= 1'b1;
              fail_status_r <= status_e'(ir_r.imm[7:0]);
            end
          end
          IK_END: begin
            ended_r      <= 1'b1;
            end_status_r <= status_e'(ir_r.imm[7:0]);
          end
          IK_BITS: begin
            if (ir_r.sub == BSRC_RESET) begin
              const_pos_r <= '0;
              bitreg_r    <= '0;
              prev_bit_r  <= 1'b0;
            end
          end
          default: ;
        endcase
      end

      // bit fetch, one bit per cycle
      // a window starts from zero, a single bit keeps the previous one
      if (shift_bit) begin
        if (bit_step_r == '0 && bits_count != COUNT_W'(1)) bitreg_r <= {4'd0, new_bit};
        else bitreg_r <= {bitreg_r[3:0], new_bit};
        bit_public_r <= (ir_r.sub == BSRC_CONST);
        if (bit_step_r == '0) prev_bit_r <= bitreg_r[0];
        bit_step_r <= bits_instr_done ? '0 : bit_step_r + 1'b1;
        if (ir_r.sub == BSRC_CONST) const_pos_r <= const_pos_r + 1'b1;
      end

      // failures found outside the program
      if (i_ld_done_valid && i_ld_done_fail && !failed_r) begin
        failed_r      <= 1'b1;
        fail_status_r <= sig_check_r ? ST_SIG_INVALID : ST_RANGE;
      end else if (i_rev_done_valid && i_rev_done_status != ST_OK && !failed_r) begin
        failed_r      <= 1'b1;
        fail_status_r <= i_rev_done_status;
      end else if (skip_one && !failed_r) begin
        failed_r      <= 1'b1;
        fail_status_r <= ST_RANGE;
      end
      if (i_rev_done_valid) flag_r <= i_rev_done_flag;

      if (resident_r && !done_r && (ended_r || halted) && !outstanding && i_drained) begin
        done_r <= 1'b1;
        if (failed_r) status_r <= fail_status_r;
        else if (ended_r) status_r <= end_status_r;
        else status_r <= ST_ABORTED;
      end
      if (halted) last_r <= 1'b1;
    end
  end

  // scoreboard, empty whenever a context is saved
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_retire || i_start || i_load) begin
      pending_r     <= '0;
      ld_count_r    <= '0;
      rev_count_r   <= '0;
      key_count_r   <= '0;
      key_has_var_r <= '0;
      key_store_r   <= '0;
      store_count_r <= '0;
      key_head_r    <= '0;
      key_tail_r    <= '0;
      for (int entry = 0; entry < KEY_QUEUE; entry++) key_var_r[entry] <= '0;
    end else begin
      if (i_ld_done_valid) pending_r[i_ld_done_dst] <= 1'b0;
      if (key_pop && key_has_var_r[key_head_r]) pending_r[key_var_r[key_head_r]] <= 1'b0;
      if (i_ld_grant && !ir_r.to_bits) pending_r[dst] <= 1'b1;
      if (key_push && ir_r.sub[1:0] == KR_LOAD) pending_r[dst] <= 1'b1;

      ld_count_r <= ld_count_r + OUTSTANDING_W'(i_ld_grant) - OUTSTANDING_W'(i_ld_done_valid);
      rev_count_r <= rev_count_r + OUTSTANDING_W'(i_rev_grant) - OUTSTANDING_W'(i_rev_done_valid);
      key_count_r <= key_count_r + OUTSTANDING_W'(key_push) - OUTSTANDING_W'(key_pop);
      store_count_r <= store_count_r + OUTSTANDING_W'(key_push && ir_r.sub[1:0] == KR_STORE)
          - OUTSTANDING_W'(key_pop && key_store_r[key_head_r]);

      if (key_push) begin
        key_var_r[key_tail_r]     <= dst;
        key_has_var_r[key_tail_r] <= (ir_r.sub[1:0] == KR_LOAD);
        key_store_r[key_tail_r]   <= (ir_r.sub[1:0] == KR_STORE);
        key_tail_r                <= key_tail_r + 1'b1;
      end
      if (key_pop) key_head_r <= key_head_r + 1'b1;
    end
  end

  assign key_push = i_key_grant;
  assign key_pop = i_key_done_valid;


  // bit buffer
  assign bits_clear = go && ir_r.kind == IK_BITS && ir_r.sub == BSRC_RESET && ir_r.imm[0];

  wdw_seq_bits #(
      .BIT_WORDS(BIT_WORDS)
  ) u_bits (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_retire || i_start || bits_clear),
      .i_valid       (i_bits_valid),
      .i_data        (i_bits_data),
      .i_last        (i_bits_last),
      .i_enable      (active),
      .i_advance     (shift_bit && ir_r.sub == BSRC_BUFFER),
      .o_available   (bit_available),
      .o_bit         (cur_bit),
      .o_position    (rd_pos),
      .o_regs        (o_buffer_regs),
      .i_load        (i_load),
      .i_load_regs   (i_load_buffer_regs),
      .i_save_rd_en  (i_save_rd_en),
      .i_save_rd_addr(i_save_rd_addr),
      .o_save_rd_data(o_save_rd_data),
      .i_load_wr_en  (i_load_wr_en),
      .i_load_wr_addr(i_load_wr_addr),
      .i_load_wr_data(i_load_wr_data)
  );

  assign o_resident = resident_r;
  assign o_done = done_r;
  assign o_status = status_r;
  assign o_ready = active && (!ir_valid_r || operands_ready);
  assign o_last = last_r;
  assign o_final = final_r;
  assign o_wants_run = active && i_run;
  assign o_unfinished = resident_r && !done_r && !ended_r;
  assign o_seg_mask = job_r.seg_mask;
  assign o_cls = job_r.cls;

  // a job that can be saved: held, drained and with nothing outstanding
  // A context past its last macro-instruction is never saved, because a record holds only jobs
  // that will run again for it.
  assign o_parked = resident_r && !done_r && !ended_r && !failed_r && !last_r && !i_stop && i_hold
      && !i_run && i_drained && !outstanding;
  assign o_quiet = resident_r && !done_r && !ended_r && !failed_r && !outstanding;

  always_comb begin
    o_regs                    = '0;
    o_regs.job                = job_r;
    o_regs.status.ended       = ended_r;
    o_regs.status.end_status  = end_status_r;
    o_regs.status.failed      = failed_r;
    o_regs.status.fail_status = fail_status_r;
    o_regs.status.last        = last_r;
    o_regs.status.final_mark  = final_r;
    o_regs.status.sig_check   = sig_check_r;
    o_regs.status.flag        = flag_r;
    o_regs.status.pair_open   = pair_open_r;
    o_regs.flow.pc            = pc_r;
    o_regs.flow.loop_sp       = loop_sp_r;
    o_regs.flow.call_sp       = call_sp_r;
    for (int level = 0; level < LOOP_DEPTH; level++) begin
      o_regs.flow.loop_start[level] = loop_start_r[level];
      o_regs.flow.loop_count[level] = loop_count_r[level];
    end
    for (int level = 0; level < CALL_DEPTH; level++) begin
      o_regs.flow.call_return[level] = call_return_r[level];
    end
    o_regs.bitreg.bitreg     = bitreg_r;
    o_regs.bitreg.prev_bit   = prev_bit_r;
    o_regs.bitreg.bit_public = bit_public_r;
    o_regs.bitreg.bit_step   = bit_step_r;
    o_regs.bitreg.windows    = windows_r;
    o_regs.bitreg.skip       = skip_r;
    o_regs.bitreg.first      = first_r;
    o_regs.bitreg.const_pos  = const_pos_r;
  end

`ifndef SYNTHESIS
  a_start_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !resident_r)
  else $error("wdw_seq_ctx: job started into a resident context");

  // a saved job is cleared by a retirement while it is still held
  a_retire_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire |-> done_r || i_hold)
  else $error("wdw_seq_ctx: retire before done");

  a_load_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !resident_r && !i_start)
  else $error("wdw_seq_ctx: context loaded into a resident context");

  a_hold_not_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |-> !i_run)
  else $error("wdw_seq_ctx: slot %0d runs while it is held", SLOT);

  a_secret_predicate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active && ir_valid_r && ir_r.kind == IK_MAC && ir_r.pred |-> bit_public_r)
  else $error("wdw_seq_ctx: predicated macro-instruction on a secret bit");

  a_done_event_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_ld_done_valid |-> ld_count_r != '0) and (i_rev_done_valid |-> rev_count_r != '0)
      and (i_key_done_valid |-> key_count_r != '0))
  else $error("wdw_seq_ctx: completion without a request");

  // a failing load is told apart only by the kind of the checked loads in flight
  a_check_kind_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ld_grant && ir_r.check != CHK_NONE && (ir_r.sub[LD_SIG_BIT] != sig_check_r)
      |-> ld_count_r == '0)
  else $error("wdw_seq_ctx: signature check issued beside another checked load");

  // A job whose drain issued its last macro-instruction ends from its bank. One whose drain
  // parked it runs again, and a half of a split sign runs again with the other half until that
  // one is done.
  logic split_half;
  logic run_seen_r;
  logic away_r;
  logic left_on_last_r;

  assign split_half = crt_job && (job_r.cls == CLS_1024 || job_r.cls == CLS_1536);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_retire || i_start || i_load) begin
      run_seen_r     <= 1'b0;
      away_r         <= 1'b0;
      left_on_last_r <= 1'b0;
    end else begin
      run_seen_r <= i_run;
      if (i_run) away_r <= 1'b0;
      else if (run_seen_r) away_r <= 1'b1;
      if (away_r && i_drained && final_r && !i_parked && (!split_half || i_peer_done))
        left_on_last_r <= 1'b1;
    end
  end

  a_no_run_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) left_on_last_r |-> !i_run)
  else $error("wdw_seq_ctx: slot %0d runs again after it left on its last macro-instruction", SLOT);

  a_stop_stream_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stopping && fwd_open_r |-> !o_mac_valid && !o_rev_valid && !o_key_valid)
  else $error("wdw_seq_ctx: slot %0d issued past an open stream while stopping", SLOT);

  // A job converting its output has passed its last macro-instruction and is never saved, so
  // the flag needs no place in the saved context.
  a_output_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rev_grant && output_op |-> last_r && !stopping)
  else $error("wdw_seq_ctx: slot %0d converted its output before its last macro-instruction", SLOT);

  a_output_not_saved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) output_r |-> !o_parked)
  else $error("wdw_seq_ctx: slot %0d offered for a save after converting its output", SLOT);

  a_output_status_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      output_r && done_r |-> status_r inside {ST_OK, ST_DMA_WRITE})
  else $error("wdw_seq_ctx: slot %0d ended %0d after converting its output", SLOT, status_r);

  a_loop_stack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go && (ir_r.kind == IK_NEXT) |-> loop_sp_r != '0)
  else $error("wdw_seq_ctx: loop end without a loop");
`endif

endmodule
