module wdw_cover_preempt (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input logic i_run,
    input logic i_stop,
    input logic i_unfinished,
    input logic i_mm_issue,
    input logic i_mm_last,
    input logic i_last
);

  typedef enum logic [1:0] {
    MM_NONE,
    MM_FIRST,
    MM_MIDDLE,
    MM_LAST
  } mm_position_e;

  covergroup cg_preempt with function sample (mm_position_e position);
    cp_position: coverpoint position {
      bins before_first = {MM_NONE};
      bins first = {MM_FIRST};
      bins middle = {MM_MIDDLE};
      bins last = {MM_LAST};
    }
  endgroup

  cg_preempt preempt_cov = new;

  // multiplications issued since the job started, counted to two
  logic [1:0] issued_r;
  logic last_r;
  logic run_r;
  mm_position_e position;

  always_comb begin
    if (last_r || i_last) position = MM_LAST;
    else if (issued_r == 2'd0) position = MM_NONE;
    else if (issued_r == 2'd1) position = MM_FIRST;
    else position = MM_MIDDLE;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= '0;
      last_r   <= 1'b0;
      run_r    <= 1'b0;
    end else begin
      run_r <= i_run;
      if (i_start) begin
        issued_r <= '0;
        last_r   <= 1'b0;
      end else if (i_mm_issue) begin
        if (issued_r != 2'd2) issued_r <= issued_r + 1'b1;
        if (i_mm_last) last_r <= 1'b1;
      end
      if (run_r && !i_run && i_unfinished && !i_stop) preempt_cov.sample(position);
    end
  end

endmodule
