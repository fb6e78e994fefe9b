module wdw_mme
  import wdw_pkg::*;
  import wdw_dp_pkg::*;
#(
    parameter int unsigned SEGMENT = 0
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_op_valid,
    output logic        o_op_ready,
    input  mac_op_t     i_op,
    input  cls_e        i_cls,
    input  logic        i_bank,
    output dp_uop_t     o_uop,
    output dp_ringctl_t o_ring_ctl,
    output logic        o_idle,
    output logic        o_op_room,
    output logic        o_bank_port_free,
    input  logic        i_zero_temps,
    output logic        o_zero_done
);

  localparam int unsigned WINDOW = 6;
  localparam int unsigned TIMELINE = WINDOW + 1;
  localparam int unsigned NUM_MM = 4;
  localparam int unsigned ZERO_CYCLES = 2;
  localparam int unsigned ZERO_WAIT = TIMELINE + 4;
  localparam int unsigned SPAN_W = 11;

  // only some fields of the class plan are needed here
  /* verilator lint_off UNUSEDSIGNAL */
  mm_plan_t plan;
  /* verilator lint_on UNUSEDSIGNAL */
  cls_e     cls_r;

  // the schedule follows a registered copy of the class, so nothing issues in the cycle it changes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cls_r <= CLS_NONE;
    else cls_r <= i_cls;
  end

  assign plan = mm_plan(cls_r);

  // operation classes and issue
  logic mm_ok;
  logic short_ok;
  logic prog_ok;
  logic accept;
  logic is_mm;
  logic is_short;
  logic is_prog;
  logic is_nop;

  always_comb begin
    is_mm    = i_op.op == MO_MM;
    is_short = i_op.op inside {MO_ADD, MO_SUB, MO_MULC, MO_MOV, MO_ZERO, MO_CSEL, MO_CSWAP};
    is_prog  = i_op.op inside {MO_PMUL, MO_LDC, MO_CHINV, MO_TSEL};
    is_nop   = !(is_mm || is_short || is_prog);
  end

  // multiplications in flight
  logic        [NUM_MM-1:0]            mm_start;
  logic        [NUM_MM-1:0]            mm_run;
  logic        [NUM_MM-1:0]            mm_busy;
  logic        [NUM_MM-1:0]            mm_pending;
  logic        [NUM_MM-1:0][VAR_W-1:0] mm_src_a;
  logic        [NUM_MM-1:0][VAR_W-1:0] mm_src_b;
  logic        [NUM_MM-1:0][VAR_W-1:0] mm_dst;
  dp_uop_t     [NUM_MM-1:0]            mm_uop;
  dp_ringctl_t [NUM_MM-1:0]            mm_ring_ctl;
  logic        [HOLD_W-1:0]            hold_base;
  logic        [       2:0]            hold_group_r;
  logic        [       9:0]            phase_r;
  logic        [       2:0]            running_count;
  logic        [NUM_MM-1:0]            free_mm;
  logic        [NUM_MM-1:0]            pick_mm;

  assign hold_base = HOLD_W'(hold_group_r * 2 * plan.slots);

  always_comb begin
    running_count = '0;
    for (int i = 0; i < NUM_MM; i++) running_count += 3'(mm_run[i]);
    free_mm = ~mm_busy;
    pick_mm = free_mm & ~(free_mm - 1'b1);
  end

  for (genvar i = 0; i < NUM_MM; i++) begin : g_mm
    wdw_mme_mm #(
        .FIRST_STEP(TIMELINE + 1),
        .TAIL      (TIMELINE + 2)
    ) u_mm (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_start    (mm_start[i]),
        .i_cls      (cls_r),
        .i_src_a    (i_op.src_a),
        .i_src_b    (i_op.src_b),
        .i_dst      (i_op.dst),
        .i_hold_base(hold_base),
        .o_run      (mm_run[i]),
        .o_busy     (mm_busy[i]),
        .o_pending  (mm_pending[i]),
        .o_src_a    (mm_src_a[i]),
        .o_src_b    (mm_src_b[i]),
        .o_dst      (mm_dst[i]),
        .o_uop      (mm_uop[i]),
        .o_ring_ctl (mm_ring_ctl[i])
    );
  end

  // timeline of micro-operations, entry k leaves k + 1 cycles from now
  dp_uop_t     [TIMELINE-1:0] line_r;
  dp_ringctl_t [TIMELINE-1:0] line_ctl_r;
  dp_uop_t                    tail_uop;
  dp_ringctl_t                tail_ctl;
  dp_uop_t     [  WINDOW-1:0] short_uop;
  logic                       short_insert;
  logic                       short_pending;
  logic                       short_busy;
  // the scoreboard needs only the opcode and variables of the short operation
  /* verilator lint_off UNUSEDSIGNAL */
  mac_op_t                    short_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       short_start;
  logic                       prog_start;
  logic                       prog_busy;
  dp_uop_t                    prog_uop;
  logic        [  SPAN_W-1:0] prog_span;
  logic        [  WINDOW-1:0] window_rd;
  logic        [  WINDOW-1:0] window_wr;
  logic        [  WINDOW-1:0] window_as;
  logic        [  WINDOW-1:0] window_cu;
  logic                       line_empty;
  logic                       zero_busy_r;
  logic                       zero_seen_r;
  logic        [         4:0] zero_count_r;

  // an early alpha correction is added five cycles after its product, so a short operation must
  // leave the small multiplier alone for the two cycles after it
  logic        [  TIMELINE:0] early_corr;

  always_comb begin
    early_corr[0] = plan.corr_early && o_uop.cu_en && o_uop.cu_addend;
    for (int k = 0; k < int'(TIMELINE); k++) begin
      early_corr[k+1] = plan.corr_early && line_r[k].cu_en && line_r[k].cu_addend;
    end
    for (int k = 0; k < int'(WINDOW); k++) begin
      window_rd[k] = line_r[k+1].rd_en;
      window_wr[k] = line_r[k+1].wr_en;
      window_as[k] = line_r[k+1].as_en;
      window_cu[k] = line_r[k+1].cu_en || early_corr[k+1] || early_corr[k];
    end
  end

  wdw_mme_short #(
      .WINDOW(WINDOW)
  ) u_short (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (short_start),
      .i_op     (i_op),
      .i_cls    (cls_r),
      .i_rd_busy(window_rd),
      .i_wr_busy(window_wr),
      .i_as_busy(window_as),
      .i_cu_busy(window_cu),
      .o_insert (short_insert),
      .o_uop    (short_uop),
      .o_pending(short_pending),
      .o_busy   (short_busy),
      .o_op     (short_op)
  );

  wdw_mme_prog #(
      .TAIL(TIMELINE + 2)
  ) u_prog (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(prog_start),
      .i_op   (i_op),
      .i_cls  (cls_r),
      .o_busy (prog_busy),
      .o_uop  (prog_uop),
      .o_span (prog_span)
  );

  // the operand reads and first products of a new MM go straight into the timeline, so the MM
  // starts as soon as it is accepted instead of waiting for the timeline to fill; its first read
  // leaves on o_uop at once, which relies on the one register stage between engine and lanes
  dp_uop_t [TIMELINE:0] start_uop;
  logic    [TIMELINE:0] start_reads;

  function automatic dp_uop_t start_step(int step, logic [VAR_W-1:0] src_a, logic [VAR_W-1:0] src_b,
                                         logic [1:0] slot_count);
    dp_uop_t uop;
    uop = '0;
    for (int slot = 0; slot < MAX_SLOTS; slot++) begin
      if (slot < int'(slot_count)) begin
        if (step == 2 * slot) begin
          uop = uop_read(uop, BANK_ADDR_W'(src_a * slot_count + BANK_ADDR_W'(slot)), RL_X);
        end
        if (step == 2 * slot + 1) begin
          uop = uop_read(uop, BANK_ADDR_W'(src_b * slot_count + BANK_ADDR_W'(slot)), RL_Y);
          uop = uop_product(uop, OA_XLO, OB_RLO, 1'b0, 2'(slot));
        end
        if (step == 2 * slot + 2) begin
          uop = uop_product(uop, OA_XHI, OB_YHI, 1'b1, 2'(slot));
        end
      end
    end
    uop.valid = uop.rd_en || uop.mul_en;
    return uop;
  endfunction

  always_comb begin
    for (int step = 0; step <= int'(TIMELINE); step++) begin
      start_uop[step] = '0;
      if (accept && is_mm) start_uop[step] = start_step(step, i_op.src_a, i_op.src_b, plan.slots);
      start_reads[step] = start_step(step, i_op.src_a, i_op.src_b, plan.slots).rd_en;
    end
  end

  // new tail entry: every running multiplication and the program engine, merged by OR
  always_comb begin
    logic [$bits(dp_uop_t)-1:0] uop_bits;
    logic [$bits(dp_ringctl_t)-1:0] ctl_bits;
    dp_uop_t zero_uop;
    dp_ringctl_t zero_ctl;
    zero_uop       = '0;
    zero_uop.valid = 1'b1;
    zero_uop.zero  = 1'b1;
    zero_ctl       = '0;
    zero_ctl.zero  = 1'b1;
    uop_bits       = prog_uop;
    ctl_bits       = '0;
    for (int i = 0; i < NUM_MM; i++) begin
      uop_bits = uop_bits | mm_uop[i];
      ctl_bits = ctl_bits | mm_ring_ctl[i];
    end
    if (zero_busy_r && (zero_count_r < 5'(ZERO_CYCLES))) begin
      uop_bits = uop_bits | zero_uop;
      ctl_bits = ctl_bits | zero_ctl;
    end
    tail_uop = dp_uop_t'(uop_bits);
    tail_ctl = dp_ringctl_t'(ctl_bits);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_r     <= '0;
      line_ctl_r <= '0;
      o_uop      <= '0;
      o_ring_ctl <= '0;
    end else begin
      o_uop <= dp_uop_t'(line_r[0] | start_uop[0]);
      o_uop.cls <= cls_r;
      o_uop.bank <= i_bank;
      o_ring_ctl <= line_ctl_r[0];
      o_ring_ctl.short_ring <= (cls_r == CLS_256) ? SHORT_9 : (cls_r == CLS_384) ? SHORT_13 :
          SHORT_NONE;
      for (int k = 0; k < int'(TIMELINE) - 1; k++) begin
        line_r[k]     <= line_r[k+1];
        line_ctl_r[k] <= line_ctl_r[k+1];
      end
      for (int k = 0; k < int'(WINDOW); k++) begin
        if (short_insert) line_r[k] <= dp_uop_t'(line_r[k+1] | short_uop[k]);
      end
      for (int k = 0; k < int'(TIMELINE) - 1; k++) begin
        if (accept && is_mm) line_r[k] <= dp_uop_t'(line_r[k+1] | start_uop[k+1]);
      end
      line_r[TIMELINE-1]     <= dp_uop_t'(tail_uop | start_uop[TIMELINE]);
      line_ctl_r[TIMELINE-1] <= tail_ctl;
    end
  end

  always_comb begin
    line_empty = !o_uop.valid;
    for (int k = 0; k < int'(TIMELINE); k++) begin
      if (line_r[k].valid || (line_ctl_r[k] != '0)) line_empty = 1'b0;
    end
  end

  // scoreboard: a new operation waits for every in-flight writer of its operands and for every
  // in-flight reader or writer of its destinations
  logic [VAR_W-1:0] new_read_a;
  logic [VAR_W-1:0] new_read_b;
  logic [VAR_W-1:0] new_write_a;
  logic [VAR_W-1:0] new_write_b;
  logic             new_reads_a;
  logic             new_reads_b;
  logic             new_reads_n;
  logic             new_writes;
  logic             hazard;

  always_comb begin
    new_read_a = i_op.src_a;
    new_read_b = i_op.src_b;
    new_write_a = i_op.dst;
    new_write_b = i_op.dst;
    new_reads_a = i_op.op inside {MO_MM, MO_ADD, MO_SUB, MO_MULC, MO_MOV, MO_CSEL, MO_CSWAP,
                                  MO_PMUL, MO_CHINV};
    new_reads_b = i_op.op inside {MO_MM, MO_ADD, MO_SUB, MO_CSEL, MO_CSWAP, MO_PMUL};
    new_reads_n = i_op.op inside {MO_MM, MO_SUB};
    new_writes = !is_nop;
    if (i_op.op == MO_CSWAP) begin
      new_write_a = i_op.src_a;
      new_write_b = i_op.src_b;
    end
  end

  function automatic logic reads_var(logic [VAR_W-1:0] variable, logic [VAR_W-1:0] a,
                                     logic [VAR_W-1:0] b, logic with_constants);
    return (variable == a) || (variable == b) ||
        (with_constants && ((variable == VAR_N) || (variable == VAR_MMK)));
  endfunction

  always_comb begin
    logic [VAR_W-1:0] short_w_a;
    logic [VAR_W-1:0] short_w_b;
    logic [VAR_W-1:0] short_r_a;
    logic [VAR_W-1:0] short_r_b;
    logic             read_after;
    logic             write_after;
    hazard = 1'b0;
    for (int i = 0; i < NUM_MM; i++) begin
      read_after  = reads_var(new_write_a, mm_src_a[i], mm_src_b[i], 1'b1);
      read_after  = read_after || reads_var(new_write_b, mm_src_a[i], mm_src_b[i], 1'b1);
      write_after = (new_write_a == mm_dst[i]) || (new_write_b == mm_dst[i]);
      if (mm_pending[i]) begin
        if (new_reads_a && (new_read_a == mm_dst[i])) hazard = 1'b1;
        if (new_reads_b && (new_read_b == mm_dst[i])) hazard = 1'b1;
        if (new_reads_n && ((mm_dst[i] == VAR_N) || (mm_dst[i] == VAR_MMK))) hazard = 1'b1;
        if (new_writes && (read_after || write_after)) hazard = 1'b1;
      end
    end
    short_r_a   = short_op.src_a;
    short_r_b   = short_op.src_b;
    short_w_a   = (short_op.op == MO_CSWAP) ? short_op.src_a : short_op.dst;
    short_w_b   = (short_op.op == MO_CSWAP) ? short_op.src_b : short_op.dst;
    read_after  = reads_var(new_write_a, short_r_a, short_r_b, short_op.op == MO_SUB);
    read_after  = read_after || reads_var(new_write_b, short_r_a, short_r_b, short_op.op == MO_SUB);
    write_after = (new_write_a == short_w_a) || (new_write_b == short_w_b);
    write_after = write_after || (new_write_a == short_w_b) || (new_write_b == short_w_a);
    if (short_busy) begin
      if (new_reads_a && ((new_read_a == short_w_a) || (new_read_a == short_w_b))) hazard = 1'b1;
      if (new_reads_b && ((new_read_b == short_w_a) || (new_read_b == short_w_b))) hazard = 1'b1;
      if (new_reads_n && ((short_w_a == VAR_N) || (short_w_a == VAR_MMK) ||
                          (short_w_b == VAR_N) || (short_w_b == VAR_MMK))) begin
        hazard = 1'b1;
      end
      if (new_writes && (read_after || write_after)) hazard = 1'b1;
    end
  end

  // issue
  logic [TIMELINE-1:0] start_clash;

  always_comb begin
    for (int k = 0; k < int'(TIMELINE); k++) begin
      start_clash[k] = start_reads[k] && line_r[k].rd_en;
    end
  end

  assign mm_ok = is_mm && !hazard && (free_mm != '0) && (start_clash == '0) &&
      (running_count < plan.inflight) && ((mm_run == '0) || (phase_r == '0));
  assign short_ok = is_short && !hazard;
  assign prog_ok = is_prog && (mm_busy == '0) && !short_busy && !prog_busy && line_empty;
  assign accept = i_op_valid && (cls_r == i_cls) && !short_pending && !prog_busy && !zero_busy_r &&
      (is_nop || mm_ok || short_ok || prog_ok);

  assign o_op_ready = accept;
  assign mm_start = (accept && is_mm) ? pick_mm : '0;
  assign short_start = accept && is_short;
  assign prog_start = accept && is_prog;

  // independent multiplications start a whole number of initiation intervals apart
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r      <= '0;
      hold_group_r <= '0;
    end else begin
      if (accept && is_mm) begin
        phase_r      <= (plan.ii == 10'd1) ? 10'd0 : 10'd1;
        hold_group_r <= (hold_group_r + 1'b1 == plan.inflight) ? 3'd0 : hold_group_r + 1'b1;
      end else if (mm_run != '0) begin
        phase_r <= (phase_r == plan.ii - 1'b1) ? '0 : phase_r + 1'b1;
      end else begin
        phase_r <= '0;
      end
    end
  end

  // zeroize lane temporaries: a few zero micro-operations, then wait for them to reach the lanes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_busy_r  <= 1'b0;
      zero_seen_r  <= 1'b0;
      zero_count_r <= '0;
      o_zero_done  <= 1'b0;
    end else begin
      o_zero_done <= 1'b0;
      if (!i_zero_temps) zero_seen_r <= 1'b0;
      if (zero_busy_r) begin
        zero_count_r <= zero_count_r + 1'b1;
        if (zero_count_r == 5'(ZERO_WAIT)) begin
          zero_busy_r <= 1'b0;
          o_zero_done <= 1'b1;
        end
      end else if (i_zero_temps && !zero_seen_r && (mm_busy == '0) && !short_busy &&
                   !prog_busy && !i_op_valid) begin
        zero_busy_r  <= 1'b1;
        zero_seen_r  <= 1'b1;
        zero_count_r <= '0;
      end
    end
  end

  // Every operation leaves the engine within one MM of its acceptance. An offered operation whose
  // own span fits in the time since the last acceptance is therefore done within one MM of now,
  // whatever is still in flight, which bounds a drain that issues it.
  logic [SPAN_W-1:0] age_r;
  logic [SPAN_W-1:0] op_span;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) age_r <= '1;
    else if (accept) age_r <= '0;
    else if (age_r != '1) age_r <= age_r + 1'b1;
  end

  always_comb begin
    op_span = '0;
    if (is_mm) op_span = SPAN_W'(plan.latency) + SPAN_W'(TIMELINE + 6);
    if (is_prog) op_span = prog_span;
    if (is_short) op_span = SPAN_W'(4 * plan.slots) + SPAN_W'(2 * (WINDOW + TIMELINE));
  end

  assign o_op_room = age_r >= op_span;

  // idle and transfer-port status
  logic idle_now;

  assign idle_now = (mm_busy == '0) && !short_busy && !prog_busy && !zero_busy_r && line_empty;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_idle <= 1'b1;
    end else begin
      o_idle <= idle_now;
    end
  end

  // the transfer decided now reaches the lanes in one or two cycles and writes a cycle later
  assign o_bank_port_free = !short_pending && !(o_uop.rd_en || o_uop.wr_en) &&
      !(line_r[0].rd_en || line_r[0].wr_en) && !(line_r[1].rd_en || line_r[1].wr_en);

`ifndef SYNTHESIS
  logic [NUM_MM-1:0] mul_use;
  logic [NUM_MM-1:0] rd_use;
  logic [NUM_MM-1:0] wr_use;
  logic [NUM_MM-1:0] cst_use;
  logic [NUM_MM-1:0] hw_use;
  logic [NUM_MM-1:0] alpha_use;
  logic [NUM_MM-1:0] as_use;
  logic [NUM_MM-1:0] cu_use;
  logic [NUM_MM-1:0] inject_use;
  logic [       8:0] mm_apart;

  always_comb begin
    for (int i = 0; i < NUM_MM; i++) begin
      mul_use[i]   = mm_uop[i].mul_en;
      rd_use[i]    = mm_uop[i].rd_en;
      wr_use[i]    = mm_uop[i].wr_en;
      cst_use[i]   = mm_uop[i].cst_en;
      hw_use[i]    = mm_uop[i].hw_en;
      alpha_use[i] = mm_ring_ctl[i].alpha_accumulate || mm_ring_ctl[i].alpha_done;
      as_use[i] = mm_uop[i].as_en;
      cu_use[i] = mm_uop[i].cu_en;
      inject_use[i] = mm_uop[i].inj_en || mm_uop[i].inj_extra || mm_uop[i].inj_copy;
    end
  end

  function automatic logic at_most_one(logic [NUM_MM-1:0] users);
    return (users & (users - 1'b1)) == '0;
  endfunction

  assign mm_apart[0] = at_most_one(mul_use);
  assign mm_apart[1] = at_most_one(rd_use);
  assign mm_apart[2] = at_most_one(wr_use);
  assign mm_apart[3] = at_most_one(cst_use);
  assign mm_apart[4] = at_most_one(hw_use);
  assign mm_apart[5] = at_most_one(alpha_use);
  assign mm_apart[6] = at_most_one(as_use);
  assign mm_apart[7] = at_most_one(cu_use);
  assign mm_apart[8] = at_most_one(inject_use);

  a_mm_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &mm_apart)
  else $error("wdw_mme %0d: overlapped multiplications collide", SEGMENT);

  // a program operation leaves the engine no later than an MM accepted in the same cycle, so a
  // drain never waits longer for one
  logic [10:0] prog_cycles_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || prog_start) prog_cycles_r <= '0;
    else if (prog_busy) prog_cycles_r <= prog_cycles_r + 1'b1;
  end

  a_prog_within_mm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      prog_busy |-> prog_cycles_r < 11'(plan.latency) + 11'd2)
  else $error("wdw_mme %0d: program operation holds the engine longer than an MM", SEGMENT);

  a_prog_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prog_uop.valid |-> (mm_run == '0))
  else $error("wdw_mme %0d: program runs beside a multiplication", SEGMENT);

  logic [WINDOW-1:0] short_rd;
  logic [WINDOW-1:0] short_wr;

  always_comb begin
    for (int k = 0; k < int'(WINDOW); k++) begin
      short_rd[k] = short_uop[k].rd_en;
      short_wr[k] = short_uop[k].wr_en;
    end
  end

  a_window_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      short_insert |-> (((short_rd & window_rd) == '0) && ((short_wr & window_wr) == '0)))
  else $error("wdw_mme %0d: short operation overlaps the timeline", SEGMENT);

  a_ready_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_op_ready |-> i_op_valid)
  else $error("wdw_mme %0d: ready without valid", SEGMENT);

  a_class_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_op_ready && !is_nop) |-> (cls_r != CLS_NONE))
  else $error("wdw_mme %0d: operation accepted without a class", SEGMENT);

  // reservation of a new MM against the ones in flight, which compares only the resource enables
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic uops_collide(dp_uop_t first, dp_uop_t second);
    return (first.rd_en && second.rd_en) || (first.wr_en && second.wr_en) ||
        (first.mul_en && second.mul_en) || (first.cst_en && second.cst_en) ||
        (first.hw_en && second.hw_en) || (first.as_en && second.as_en) ||
        (first.cu_en && second.cu_en);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [TIMELINE:0] start_collide;

  always_comb begin
    for (int k = 0; k < int'(TIMELINE); k++) begin
      start_collide[k] = uops_collide(start_uop[k], line_r[k]);
    end
    start_collide[TIMELINE] = uops_collide(start_uop[TIMELINE], tail_uop);
  end

  a_mm_start_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept && is_mm) |-> (start_collide == '0))
  else $error("wdw_mme %0d: new multiplication collides with one in flight", SEGMENT);

  a_mm_start_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (accept && is_mm) |-> !short_insert)
  else $error("wdw_mme %0d: short operation inserted beside a starting multiplication", SEGMENT);

  a_mm_within_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept && is_mm) |-> (running_count < plan.inflight))
  else $error("wdw_mme %0d: more multiplications in flight than the class allows", SEGMENT);

  // Operands are followed by their own record of unwritten variables, set when a writer is
  // accepted and cleared when its last slot leaves for the lanes, so the check does not reuse
  // the scoreboard it checks. A write leaving in the accept cycle counts as done because the
  // first operand read leaves a cycle later and both reach the bank after the same delay.
  localparam int unsigned NUM_VARS = 2 ** VAR_W;

  logic [NUM_VARS-1:0] unwritten_r;
  logic [NUM_VARS-1:0] written_now;
  logic [NUM_VARS-1:0] unwritten_now;
  logic [NUM_VARS-1:0] issued_now;
  logic                issues_writer;

  assign issues_writer = accept && !is_nop;

  always_comb begin
    logic [BANK_ADDR_W-1:0] last_addr;
    written_now = '0;
    issued_now  = '0;
    for (int v = 0; v < int'(NUM_VARS); v++) begin
      last_addr = BANK_ADDR_W'(v * int'(plan.slots) + int'(plan.slots) - 1);
      written_now[v] = o_uop.valid && o_uop.wr_en && (o_uop.wr_addr == last_addr);
    end
    if (issues_writer) begin
      issued_now[new_write_a] = 1'b1;
      issued_now[new_write_b] = 1'b1;
    end
    unwritten_now = unwritten_r & ~written_now;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) unwritten_r <= '0;
    else unwritten_r <= unwritten_now | issued_now;
  end

  a_mm_operands_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept && is_mm) |-> !(unwritten_now[i_op.src_a] || unwritten_now[i_op.src_b] ||
                              unwritten_now[VAR_N] || unwritten_now[VAR_MMK]))
  else $error("wdw_mme %0d: multiplication issued before its operand is written", SEGMENT);
`endif

endmodule
