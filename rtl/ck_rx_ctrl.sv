// Receive packet sequencer

module ck_rx_ctrl
  import ck_pkg::*;
#(
    parameter type slip_req_t = ck_slip_req_t
) (
    input logic clk,
    input logic rst_n,

    input logic    enable,
    input ck_ctx_t ctx_next,

    input logic              smp_valid,
    input logic [PIDX_W-1:0] smp_pidx,

    input logic trigger,
    input logic trig_sample,
    input logic false_trig,
    input logic fall_valid,

    input logic              dec_valid,
    input logic              dec_ok,
    input logic [SIDX_W-1:0] dec_start_sidx,
    input logic [SIDX_W-1:0] dec_theta1,
    input logic [SIDX_W-1:0] dec_p1,

    input logic      slip_ack,
    input slip_req_t slip_ack_req,

    output ck_ctx_slots_t ctx_slots,
    output logic          cur_pkt,

    output logic arm,
    output logic rearm,
    output logic [PIDX_W-1:0] rearm_pidx,
    output logic seq_abort,
    output logic agc_freeze,
    output logic agc_release,

    output logic [MAX_ANT-1:0] ant_mask,

    output logic [2:0] stat_state,
    output logic       stat_detect,
    output logic       stat_false_trig,
    output logic       stat_sync_fail
);

  localparam int unsigned LEFT_W = SYM_CNT_W + 1;
  localparam logic [SIDX_W-1:0] ONE_SAMPLE = SIDX_W'(1'b1);

  // Pairs from the decision's last pair to the detector's pair in the cycle after it
  localparam int unsigned S_RESUME = 46;
  localparam int unsigned C_RESUME = 38;
  localparam int unsigned END_RESUME = 2;
  localparam int unsigned LS1_PAIRS = FFT_N / 2;

  // Symbol count from which the packet end is always the later resume pair
  localparam logic [SYM_CNT_W-1:0] LONG_PACKET = SYM_CNT_W'(16);

  typedef enum logic [2:0] {
    SEQ_IDLE   = 3'd0,
    SEQ_SEARCH = 3'd1,
    SEQ_ACQ    = 3'd2,
    SEQ_FINE   = 3'd3,
    SEQ_RUN    = 3'd4
  } seq_state_e;

  seq_state_e              state_q;
  seq_state_e              state_d;
  logic                    fill_pkt_q;
  logic       [SIDX_W-1:0] in_next_q;
  logic       [SIDX_W-1:0] bound_q;
  logic       [LEFT_W-1:0] left_q;
  logic       [SIDX_W-1:0] bound_lead;
  logic                    bound_passed;
  logic                    trigger_seen;
  logic                    retrigger_seen;
  logic                    detect_seen;
  logic                    false_seen;
  logic                    gain_frozen_q;
  logic                    dec_pass;
  logic                    dec_fail;
  logic                    run_step;
  logic                    run_end;
  logic                    slip_seen;
  logic                    disable_seen;
  logic       [SIDX_W-1:0] cur_period;
  logic       [SIDX_W-1:0] slip_delta;
  logic       [PIDX_W-1:0] s_last;
  logic       [PIDX_W-1:0] c_last;
  logic       [PIDX_W-1:0] s_resume;
  logic       [PIDX_W-1:0] c_resume;
  logic       [PIDX_W-1:0] s_ahead;
  logic       [PIDX_W-1:0] dec_resume;
  logic       [PIDX_W-1:0] dec_resume_q;
  logic       [PIDX_W-1:0] late_resume;
  logic       [PIDX_W-1:0] end_resume;
  logic       [PIDX_W-1:0] late_ahead;
  logic                    late_wins;
  logic       [PIDX_W-1:0] run_resume;

  // Classify this cycle's events
  assign bound_lead = in_next_q - bound_q;
  assign bound_passed = !bound_lead[SIDX_W-1];
  assign trigger_seen = enable && state_q == SEQ_SEARCH && trigger;
  assign retrigger_seen = enable && state_q == SEQ_ACQ && trigger;
  assign detect_seen = trigger_seen || retrigger_seen;
  assign false_seen = (enable && state_q == SEQ_ACQ && false_trig) || (trigger_seen && false_trig);
  assign dec_pass = enable && state_q == SEQ_FINE && dec_valid && dec_ok;
  assign dec_fail = enable && state_q == SEQ_FINE && dec_valid && !dec_ok;
  assign run_step = enable && state_q == SEQ_RUN && bound_passed;
  assign run_end = run_step && left_q == '0;
  assign slip_seen = enable && state_q == SEQ_RUN && slip_ack && slip_ack_req.pkt == cur_pkt;
  assign disable_seen = !enable && state_q != SEQ_IDLE;

  // Choose the next state
  always_comb begin
    state_d = state_q;
    if (!enable) begin
      state_d = SEQ_IDLE;
    end else begin
      case (state_q)
        SEQ_IDLE: state_d = SEQ_SEARCH;
        SEQ_SEARCH: begin
          if (trigger && !false_trig) begin
            state_d = SEQ_ACQ;
          end
        end
        SEQ_ACQ: begin
          // Follow a new trigger that comes after the false trigger in one pair
          if (false_trig) begin
            if (!trigger) begin
              state_d = SEQ_SEARCH;
            end
          end else if (fall_valid) begin
            state_d = SEQ_FINE;
          end
        end
        SEQ_FINE: begin
          if (dec_valid) begin
            state_d = dec_ok ? SEQ_RUN : SEQ_SEARCH;
          end
        end
        SEQ_RUN: begin
          if (run_end) begin
            state_d = SEQ_SEARCH;
          end
        end
        default:  state_d = SEQ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // Snapshot the context at the trigger
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_slots  <= '0;
      cur_pkt    <= 1'b0;
      fill_pkt_q <= 1'b0;
    end else begin
      if (detect_seen) begin
        ctx_slots[fill_pkt_q] <= ctx_next;
        cur_pkt               <= fill_pkt_q;
      end
      if (dec_pass) begin
        fill_pkt_q <= !cur_pkt;
      end
    end
  end

  // Track the input position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_next_q <= '0;
    end else if (smp_valid) begin
      in_next_q <= {smp_pidx + PIDX_W'(1'b1), 1'b0};
    end
  end

  // Step the packet end bound one period at a time
  assign cur_period = SIDX_W'(symbol_period(ctx_slots[cur_pkt].cp_long));
  assign slip_delta = !slip_seen ? '0 : slip_ack_req.late ? ONE_SAMPLE : -ONE_SAMPLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_q <= '0;
      left_q  <= '0;
    end else if (dec_pass) begin
      bound_q <= dec_start_sidx + SIDX_W'(FFT_N) + SIDX_W'(ctx_slots[cur_pkt].timing.backoff);
      left_q  <= LEFT_W'(ctx_slots[cur_pkt].num_data) + LEFT_W'(1'b1);
    end else if (run_step && !run_end) begin
      bound_q <= bound_q + cur_period + slip_delta;
      left_q  <= left_q - LEFT_W'(1'b1);
    end else if (slip_seen) begin
      bound_q <= bound_q + slip_delta;
    end
  end

  // Find the resume pair after the decision
  assign s_last = PIDX_W'((dec_theta1 + cur_period + SIDX_W'(ctx_slots[cur_pkt].timing.tol)) >> 1);
  assign c_last = PIDX_W'((dec_p1 + cur_period) >> 1);
  assign s_resume = s_last + PIDX_W'(ctx_slots[cur_pkt].timing.nc[6:1]) + PIDX_W'(LS1_PAIRS + S_RESUME);
  assign c_resume = c_last + PIDX_W'(LS1_PAIRS + C_RESUME);
  assign s_ahead = s_resume - c_resume;
  assign dec_resume = s_ahead[PIDX_W-1] ? c_resume : s_resume;

  // Resume after the packet end or after the late decision's bound steps
  // A decision that comes after the input passed some bounds steps them one a cycle.
  assign late_resume = dec_resume_q + PIDX_W'(ctx_slots[cur_pkt].num_data) + PIDX_W'(END_RESUME);
  assign end_resume = PIDX_W'((bound_q - ONE_SAMPLE) >> 1) + PIDX_W'(END_RESUME);
  // Compare the two only for a short packet
  // A long packet's end lies more than 2^14 pairs past its decision, where the signed difference
  // wraps, and its end is then always the later one.
  assign late_ahead = late_resume - end_resume;
  assign late_wins = !late_ahead[PIDX_W-1] && ctx_slots[cur_pkt].num_data < LONG_PACKET;
  assign run_resume = late_wins ? late_resume : end_resume;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_resume_q <= '0;
      rearm_pidx   <= '0;
    end else begin
      if (dec_valid) begin
        dec_resume_q <= dec_resume;
      end
      if (dec_fail) begin
        rearm_pidx <= dec_resume;
      end else if (run_end) begin
        rearm_pidx <= run_resume;
      end
    end
  end

  // Register the strobes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rearm           <= 1'b0;
      seq_abort       <= 1'b0;
      stat_detect     <= 1'b0;
      stat_false_trig <= 1'b0;
      stat_sync_fail  <= 1'b0;
    end else begin
      rearm           <= dec_fail || run_end;
      seq_abort       <= disable_seen;
      stat_detect     <= detect_seen;
      stat_false_trig <= false_seen;
      stat_sync_fail  <= dec_fail;
    end
  end

  // Drive the gain strobes from the port level
  // The strobes are combinational on the detector's events, so a freeze and a false trigger's
  // release leave in the detector's cycle. A release still owed at a new trigger is dropped and
  // the new packet keeps the frozen gain.
  assign agc_freeze = state_q == SEQ_SEARCH && trigger && !gain_frozen_q;
  assign agc_release = (state_q == SEQ_ACQ && false_trig && !trigger)
      || (gain_frozen_q && (state_q == SEQ_IDLE || (state_q == SEQ_SEARCH && !trigger)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_frozen_q <= 1'b0;
    end else if (agc_freeze) begin
      gain_frozen_q <= 1'b1;
    end else if (agc_release) begin
      gain_frozen_q <= 1'b0;
    end
  end

  // Drive the levels
  assign arm = state_q != SEQ_IDLE;
  assign stat_state = state_q;

  always_comb begin
    if (state_q == SEQ_ACQ || state_q == SEQ_FINE || state_q == SEQ_RUN) begin
      ant_mask = ctx_slots[cur_pkt].ant_mask;
    end else begin
      ant_mask = ctx_next.ant_mask;
    end
  end

  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n) state_q inside {SEQ_IDLE, SEQ_SEARCH,
                                                                        SEQ_ACQ, SEQ_FINE, SEQ_RUN})
  else $error("ck_rx_ctrl: illegal state %0d", state_q);

  assert property (@(posedge clk) disable iff (!rst_n) trigger |-> state_q inside {SEQ_SEARCH, SEQ_ACQ})
  else $error("ck_rx_ctrl: trigger outside search and acquisition");

  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == SEQ_SEARCH && trigger && false_trig |-> !trig_sample)
  else $error("ck_rx_ctrl: false trigger before the trigger in search");

  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == SEQ_ACQ && trigger |-> false_trig && trig_sample)
  else $error("ck_rx_ctrl: trigger in acquisition without a false trigger before it");

  assert property (@(posedge clk) disable iff (!rst_n) enable && fall_valid |-> state_q == SEQ_ACQ)
  else $error("ck_rx_ctrl: plateau fall outside acquisition");

  assert property (@(posedge clk) disable iff (!rst_n) enable && dec_valid |-> state_q == SEQ_FINE)
  else $error("ck_rx_ctrl: decision outside fine search");

  assert property (@(posedge clk) disable iff (!rst_n) rearm |-> agc_release)
  else $error("ck_rx_ctrl: re-arm without release");

  assert property (@(posedge clk) disable iff (!rst_n)
    detect_seen && !(trigger_seen && false_trig) |=> state_q == SEQ_ACQ && cur_pkt == $past(
      fill_pkt_q
  ))
  else $error("ck_rx_ctrl: trigger did not start acquisition");

  assert property (@(posedge clk) disable iff (!rst_n) !(agc_freeze && agc_release))
  else $error("ck_rx_ctrl: freeze and release together");

  assert property (@(posedge clk) disable iff (!rst_n) agc_freeze |-> !gain_frozen_q)
  else $error("ck_rx_ctrl: freeze while the gain is frozen");

  assert property (@(posedge clk) disable iff (!rst_n) agc_release |-> gain_frozen_q)
  else $error("ck_rx_ctrl: release while the gain is free");

  assert property (@(posedge clk) disable iff (!rst_n)
    state_q inside {SEQ_ACQ, SEQ_FINE, SEQ_RUN} |-> gain_frozen_q)
  else $error("ck_rx_ctrl: gain free during a packet");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {arm, rearm, seq_abort, agc_freeze, agc_release, cur_pkt, stat_state}
  ))
  else $error("ck_rx_ctrl: unknown control output");

endmodule
