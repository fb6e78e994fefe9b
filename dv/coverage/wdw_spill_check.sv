// kinds of event, as in dv/tests/spill_check.h
package wdw_spill_check_pkg;
  localparam int SC_KEY_WORD = 0;
  localparam int SC_SPILL_START = 1;
  localparam int SC_TAG_STORE = 2;
  localparam int SC_SPILL_REQ = 3;
  localparam int SC_RESTORE_REQ = 4;
  localparam int SC_SPILL_DONE = 5;
  localparam int SC_RESTORE_DONE = 6;

  import "DPI-C" function void wdw_spill_check_event(
    input int kind,
    input int record,
    input int word0,
    input int word1,
    input int word2,
    input int word3
  );
endpackage

module wdw_spill_check
  import wdw_pkg::*;
  import wdw_spill_check_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_ent_valid,
    input logic [63:0]               i_ent_data,
    input logic                      i_ent_ready,
    input logic                      i_ent_owned,
    input logic                      i_spill_start,
    input logic [SPILL_RECORD_W-1:0] i_spill_record,
    input logic [63:0]               i_spill_iv,
    input logic                      i_tag_store,
    input logic [SPILL_RECORD_W-1:0] i_tag_record,
    input logic [127:0]              i_tag,
    input logic                      i_spill_req_take,
    input spill_req_t                i_spill_req,
    input logic                      i_restore_req_take,
    input restore_req_t              i_restore_req,
    input logic                      i_spill_done_valid,
    input spill_done_t               i_spill_done,
    input logic                      i_restore_done_valid,
    input restore_done_t             i_restore_done
);

  // identity fields of a spill request: queue, tenant, class, operation, key type, flags
  function automatic int ident_word(spill_ident_t ident);
    return int'({ident.key_type, ident.op, ident.cls, ident.tenant, ident.queue});
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      if (i_ent_valid && i_ent_ready && i_ent_owned)
        wdw_spill_check_event(SC_KEY_WORD, 0, int'(i_ent_data[31:0]), int'(i_ent_data[63:32]), 0, 0);
      if (i_spill_start)
        wdw_spill_check_event(SC_SPILL_START, int'(i_spill_record), int'(i_spill_iv[31:0]),
                              int'(i_spill_iv[63:32]), 0, 0);
      if (i_tag_store)
        wdw_spill_check_event(SC_TAG_STORE, int'(i_tag_record), int'(i_tag[31:0]), int'(i_tag[63:32]),
                              int'(i_tag[95:64]), int'(i_tag[127:96]));
      if (i_spill_req_take)
        wdw_spill_check_event(SC_SPILL_REQ, int'(i_spill_req.record), int'(i_spill_req.job),
                              ident_word(i_spill_req.ident), int'(i_spill_req.ident.flags),
                              int'(i_spill_req.split));
      if (i_restore_req_take)
        wdw_spill_check_event(SC_RESTORE_REQ, int'(i_restore_req.record), int'(i_restore_req.job), 0, 0, 0);
      if (i_spill_done_valid)
        wdw_spill_check_event(SC_SPILL_DONE, int'(i_spill_done.record), int'(i_spill_done.job),
                              int'(i_spill_done.ok), 0, 0);
      if (i_restore_done_valid)
        wdw_spill_check_event(SC_RESTORE_DONE, int'(i_restore_done.record), int'(i_restore_done.job),
                              int'(i_restore_done.status), 0, 0);
    end
  end

endmodule

bind wdw_spill wdw_spill_check u_spill_check (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_ent_valid         (i_ent_valid),
    .i_ent_data          (i_ent_data),
    .i_ent_ready         (o_ent_ready),
    .i_ent_owned         (o_ent_owned),
    .i_spill_start       (mon_spill_start),
    .i_spill_record      (mon_spill_record),
    .i_spill_iv          (mon_spill_iv),
    .i_tag_store         (mon_tag_store),
    .i_tag_record        (mon_tag_record),
    .i_tag               (mon_tag),
    .i_spill_req_take    (i_spill_req_valid && o_spill_req_ready),
    .i_spill_req         (i_spill_req),
    .i_restore_req_take  (i_restore_req_valid && o_restore_req_ready),
    .i_restore_req       (i_restore_req),
    .i_spill_done_valid  (o_spill_done_valid),
    .i_spill_done        (o_spill_done),
    .i_restore_done_valid(o_restore_done_valid),
    .i_restore_done      (o_restore_done)
);
