// Register file checker

module ck_regs_sva
  import ck_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_BUILD
) (
    input logic            clk,
    input logic            rst_n,
    input ck_apb_req_t     apb_req,
    input ck_apb_rsp_t     apb_rsp,
    input logic            draining,
    input logic            enable,
    input ck_ctx_t         ctx_next,
    input ck_short_coef_t  short_coef,
    input ck_long_coef_t   long_coef,
    input ck_long_qpsk_t   long_qpsk,
    input ck_pilot_table_t pilot_table,
    input ck_pilot_mask_t  pilot_mask
);

  localparam logic [MAX_ANT-1:0] BUILT_ANTENNAS = MAX_ANT'((1 << CFG.num_ant) - 1);

  // Follow the requester as the proof harness does
  `include "ck_regs_shadow.svh"

  // Count what the properties have seen
  int unsigned commits_refused = 0;
  int unsigned commits_accepted = 0;
  int unsigned enabled_writes = 0;
  int unsigned drain_writes = 0;
  int unsigned table_writes = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      commits_refused <= commits_refused + 32'(commit && !staged_valid);
      commits_accepted <= commits_accepted + 32'(commit && staged_valid);
      enabled_writes <= enabled_writes + 32'(write && enable);
      drain_writes <= drain_writes + 32'(table_write && draining && !enable);
      table_writes <= table_writes + 32'(table_write && !draining && !enable);
    end
  end

  // Table properties
  // The harness states these as immediate assertions, the only form the proof front end reads.
  tables_frozen : assert property (@(posedge clk) disable iff (!rst_n)
    enable || draining |=> $stable(short_coef) && $stable(long_coef) && $stable(long_qpsk)
        && $stable(pilot_table) && $stable(pilot_mask))
  else $error("ck_regs_sva: a table changed while enabled or draining");

  table_write_refused : assert property (@(posedge clk) disable iff (!rst_n)
    table_write && (enable || draining) |-> apb_rsp.pready && apb_rsp.pslverr)
  else $error("ck_regs_sva: a table write accepted while enabled or draining");

  table_write_accepted : assert property (@(posedge clk) disable iff (!rst_n)
    table_write && !enable && !draining |-> !apb_rsp.pslverr)
  else $error("ck_regs_sva: a table write refused while idle");

  enable_needs_pilots : assert property (@(posedge clk) disable iff (!rst_n)
    $rose(enable) |-> pilots_valid(pilot_table))
  else $error("ck_regs_sva: enabled with an invalid pilot table");

  // APB response properties
  no_ready_in_reset : assert property (@(posedge clk)
    !rst_n |-> !apb_rsp.pready)
  else $error("ck_regs_sva: pready during reset");

  ready_in_access : assert property (@(posedge clk) disable iff (!rst_n)
    apb_rsp.pready |-> access && (setup_q || waiting_q))
  else $error("ck_regs_sva: pready outside an access phase");

  access_completes : assert property (@(posedge clk) disable iff (!rst_n)
    access |-> apb_rsp.pready)
  else $error("ck_regs_sva: access phase without pready");

  // Commit properties
  refused_commit_keeps_set : assert property (@(posedge clk) disable iff (!rst_n)
    commit && !staged_valid |=> $stable(ctx_next))
  else $error("ck_regs_sva: a refused commit changed the committed set");

  set_changes_on_commit : assert property (@(posedge clk) disable iff (!rst_n)
    !(commit && staged_valid) |=> $stable(ctx_next))
  else $error("ck_regs_sva: the committed set changed without a commit");

  committed_fields : assert property (@(posedge clk) disable iff (!rst_n)
    commit && staged_valid |=> ctx_next.cp_long == $past(cp_long)
        && ctx_next.num_data == $past(num_data) && ctx_next.ant_mask == $past(ant_mask)
        && ctx_next.timing.nc == $past(nc) && ctx_next.timing.backoff == $past(backoff)
        && ctx_next.timing.tol == $past(tol)
        && ctx_next.timing.search_offset == $past(search_offset)
        && ctx_next.timing.search_len == $past(search_len))
  else $error("ck_regs_sva: committed set differs from the staged writes");

endmodule
