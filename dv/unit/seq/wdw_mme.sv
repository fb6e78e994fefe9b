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

  import "DPI-C" function void mme_exec(
    input int segment,
    input int cls,
    input int bank,
    input int op,
    input int dst,
    input int src_a,
    input int src_b,
    input int imm,
    input int bit_value,
    input longint cycle
  );
  import "DPI-C" function int mme_port_free(
    input int segment,
    input longint cycle
  );
  import "DPI-C" function int mme_hold(
    input int segment,
    input int valid,
    input int op,
    input int dst,
    input longint cycle
  );
  import "DPI-C" function void mme_zero(
    input int segment,
    input longint cycle
  );

  localparam int unsigned ZERO_CYCLES = 12;

  longint cycle_r;
  longint ready_at_r    [128];
  longint last_mm_r;
  longint last_accept_r;
  longint busy_until_r;
  int     zero_count_r;
  logic   zero_seen_r;
  logic   port_free_r;
  logic   zero_done_r;
  longint operands_at;
  longint interval;
  longint latency;
  logic   held;

  always_comb begin
    operands_at = ready_at_r[i_op.src_a];
    if (ready_at_r[i_op.src_b] > operands_at) operands_at = ready_at_r[i_op.src_b];
    if (ready_at_r[i_op.dst] > operands_at) operands_at = ready_at_r[i_op.dst];
    if (ready_at_r[0] > operands_at) operands_at = ready_at_r[0];
    if (ready_at_r[1] > operands_at) operands_at = ready_at_r[1];
    if (i_op.op == MO_TSEL) operands_at = busy_until_r;
    interval = (i_cls == CLS_256) ? 28 : (i_cls == CLS_384) ? 36 : 172;
    case (i_op.op)
      MO_MM:    latency = (i_cls == CLS_256) ? 92 : (i_cls == CLS_384) ? 100 : 185;
      MO_CHINV: latency = 70;
      default:  latency = 8;
    endcase
  end

  // the testbench can keep one macro-instruction waiting for the engine
  assign held = mme_hold(SEGMENT, int'(i_op_valid), int'(i_op.op), int'(i_op.dst), cycle_r) != 0;

  assign o_op_ready = i_op_valid && !held && zero_count_r == 0 && cycle_r >= operands_at
      && (i_op.op != MO_MM || cycle_r >= last_mm_r + interval);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r       <= 0;
      last_mm_r     <= -1000;
      last_accept_r <= -1000;
      busy_until_r  <= 0;
      zero_count_r  <= 0;
      zero_seen_r   <= 1'b0;
      port_free_r   <= 1'b1;
      zero_done_r   <= 1'b0;
      for (int index = 0; index < 128; index++) ready_at_r[index] <= 0;
    end else begin
      cycle_r     <= cycle_r + 1;
      port_free_r <= mme_port_free(SEGMENT, cycle_r) != 0;
      zero_done_r <= 1'b0;
      if (i_op_valid && o_op_ready) begin
        mme_exec(SEGMENT, int'(i_cls), int'(i_bank), int'(i_op.op), int'(i_op.dst),
                 int'(i_op.src_a), int'(i_op.src_b), int'(i_op.imm), int'(i_op.bit_value), cycle_r);
        if (i_op.op == MO_MM) last_mm_r <= cycle_r;
        last_accept_r <= cycle_r;
        if (i_op.op == MO_CSWAP) begin
          ready_at_r[i_op.src_a] <= cycle_r + latency;
          ready_at_r[i_op.src_b] <= cycle_r + latency;
        end else begin
          ready_at_r[i_op.dst] <= cycle_r + latency;
        end
        if (cycle_r + latency > busy_until_r) busy_until_r <= cycle_r + latency;
      end
      // the request is a level held until done
      if (!i_zero_temps) zero_seen_r <= 1'b0;
      if (i_zero_temps && !zero_seen_r && zero_count_r == 0) begin
        zero_count_r <= ZERO_CYCLES;
        zero_seen_r  <= 1'b1;
        mme_zero(SEGMENT, cycle_r);
      end else if (zero_count_r != 0) begin
        zero_count_r <= zero_count_r - 1;
        if (zero_count_r == 1) zero_done_r <= 1'b1;
      end
    end
  end

  import "DPI-C" function void mme_uop_width(input int width);

  initial mme_uop_width($bits(dp_uop_t));

  // the micro-operation carries only a signature of the engine, so the testbench can check the
  // segment multiplexer
  assign o_uop = dp_uop_t'({8'ha5, 6'd0, 2'(SEGMENT)});
  assign o_ring_ctl = '0;

  assign o_idle = (cycle_r >= busy_until_r) && !(i_op_valid && o_op_ready);

  // no operation of the model outlasts an MM, so one whose latency fits in the time since the last
  // acceptance ends within one MM of now
  assign o_op_room = cycle_r - last_accept_r >= latency + 1;
  assign o_bank_port_free = port_free_r;
  assign o_zero_done = zero_done_r;

endmodule
