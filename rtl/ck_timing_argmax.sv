// Fine timing windowed argmax

module ck_timing_argmax
  import ck_pkg::*;
#(
    parameter int unsigned VALUE_W      = 31,
    parameter type         payload_t    = logic,
    parameter int unsigned STREAM_DELAY = 0,
    parameter bit          LAST_NEAR    = 1'b0,
    parameter int unsigned NEAR_SHIFT   = 6
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                arm,
    input  logic                                need_arm,
    input  logic     [ SIDX_W-1:0]              first,
    input  logic     [ SIDX_W-1:0]              count,
    input  logic                                in_valid,
    input  logic     [ PIDX_W-1:0]              in_pidx,
    input  logic     [        1:0][VALUE_W-1:0] in_value,
    input  payload_t [        1:0]              in_payload,
    output logic                                done,
    output logic     [VALUE_W-1:0]              best_value,
    output logic     [ SIDX_W-1:0]              best_pos,
    output payload_t                            best_payload
);

  logic                                stream_valid;
  logic     [ PIDX_W-1:0]              stream_pidx;
  logic     [        1:0][VALUE_W-1:0] stream_value;
  payload_t [        1:0]              stream_payload;
  logic                                armed;
  logic     [ SIDX_W-1:0]              first_q;
  logic     [ SIDX_W-1:0]              count_q;
  logic     [ SIDX_W-1:0]              last_q;
  logic     [ SIDX_W-1:0]              offset_even;
  logic     [ SIDX_W-1:0]              offset_odd;
  logic     [ SIDX_W-1:0]              beyond;
  logic                                order_valid;
  logic     [ PIDX_W-1:0]              order_pidx;
  logic     [        1:0][VALUE_W-1:0] order_value;
  payload_t [        1:0]              order_payload;
  logic     [        1:0]              order_inside;
  logic                                order_even_first;
  logic                                order_end;
  logic                                pick_valid;
  logic                                pick_end;
  logic     [VALUE_W-1:0]              pick_value;
  logic                                pick_even;
  logic                                max_rises;
  logic                                found;
  logic     [VALUE_W-1:0]              found_value;
  logic     [ SIDX_W-1:0]              found_pos;
  payload_t                            found_payload;

  // Delay the stream when the window depends on another search
  if (STREAM_DELAY == 0) begin : g_direct
    assign stream_valid = in_valid;
    assign stream_pidx = in_pidx;
    assign stream_value = in_value;
    assign stream_payload = in_payload;
  end else begin : g_delayed
    logic     [STREAM_DELAY-1:0]                          valid_pipe;
    logic     [STREAM_DELAY-1:0][PIDX_W-1:0]              pidx_pipe;
    logic     [STREAM_DELAY-1:0][       1:0][VALUE_W-1:0] value_pipe;
    payload_t [STREAM_DELAY-1:0][       1:0]              payload_pipe;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_pipe <= '0;
      end else begin
        valid_pipe <= {valid_pipe[STREAM_DELAY-2:0], in_valid};
      end
    end

    always_ff @(posedge clk) begin
      pidx_pipe[0] <= in_pidx;
      value_pipe[0] <= in_value;
      payload_pipe[0] <= in_payload;
      for (int unsigned d = 1; d < STREAM_DELAY; d++) begin
        pidx_pipe[d] <= pidx_pipe[d-1];
        value_pipe[d] <= value_pipe[d-1];
        payload_pipe[d] <= payload_pipe[d-1];
      end
    end

    assign stream_valid = valid_pipe[STREAM_DELAY-1];
    assign stream_pidx = pidx_pipe[STREAM_DELAY-1];
    assign stream_value = value_pipe[STREAM_DELAY-1];
    assign stream_payload = payload_pipe[STREAM_DELAY-1];
  end

  // Register the window
  always_ff @(posedge clk) begin
    first_q <= first;
    count_q <= count;
    last_q  <= first + count - 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
    end else begin
      armed <= arm;
    end
  end

  // Compare the pair and test the window
  assign offset_even = {stream_pidx, 1'b0} - first_q;
  assign offset_odd = {stream_pidx, 1'b1} - first_q;
  assign beyond = {stream_pidx, 1'b1} - last_q;

  always_ff @(posedge clk) begin
    order_pidx <= stream_pidx;
    order_value <= stream_value;
    order_payload <= stream_payload;
    order_inside[0] <= offset_even < count_q;
    order_inside[1] <= offset_odd < count_q;
    order_even_first <= stream_value[0] >= stream_value[1];
    order_end <= !beyond[SIDX_W-1];
  end

  // Pick the pair's larger value
  // The even position wins a tie because it is earlier.
  assign pick_even = order_inside[0] && (!order_inside[1] || order_even_first);

  always_ff @(posedge clk) begin
    pick_value <= pick_even ? order_value[0] : order_value[1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_valid <= 1'b0;
      pick_valid <= 1'b0;
      pick_end <= 1'b0;
    end else begin
      order_valid <= stream_valid && armed;
      pick_valid <= order_valid && armed && |order_inside;
      pick_end <= order_valid && armed && order_end;
    end
  end

  // Track the search state
  // Both flags clear after any cycle with arm low, so a search that opens in the next cycle
  // starts with none of the previous search's results.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found <= 1'b0;
      done  <= 1'b0;
    end else if (!armed || !arm) begin
      found <= 1'b0;
      done  <= 1'b0;
    end else begin
      if (pick_valid) begin
        found <= 1'b1;
      end
      if (pick_end) begin
        done <= 1'b1;
      end
    end
  end

  assign max_rises = !found || pick_value > found_value;

  if (LAST_NEAR) begin : g_last_near
    localparam int unsigned NEAR_W = VALUE_W + 1;

    logic     [       1:0][NEAR_W-1:0] order_near;
    logic     [       1:0]             pick_inside;
    logic     [       1:0][NEAR_W-1:0] pick_near;
    logic                              pick_odd_over_even;
    logic     [PIDX_W-1:0]             pick_pidx;
    payload_t [       1:0]             pick_payload;
    logic                              odd_near;
    logic                              even_near;

    // Raise each value by its 1/64 share
    always_ff @(posedge clk) begin
      for (int r = 0; r < 2; r++) begin
        order_near[r] <= NEAR_W'(stream_value[r]) + NEAR_W'(stream_value[r] >> NEAR_SHIFT);
      end
    end

    // Keep both positions of the pair
    // Without an even position in the window the odd one only has to reach the running maximum.
    always_ff @(posedge clk) begin
      pick_inside <= order_inside;
      pick_near <= order_near;
      pick_odd_over_even <= !order_inside[0] || order_near[1] >= NEAR_W'(order_value[0]);
      pick_pidx <= order_pidx;
      pick_payload <= order_payload;
    end

    // Test both positions against the running maximum
    assign odd_near = pick_inside[1] && pick_odd_over_even
        && (!found || pick_near[1] >= NEAR_W'(found_value));
    assign even_near = pick_inside[0] && (!found || pick_near[0] >= NEAR_W'(found_value));

    // Keep the maximum and move to the last position near it
    always_ff @(posedge clk) begin
      if (armed && pick_valid) begin
        if (max_rises) begin
          found_value <= pick_value;
        end
        if (odd_near) begin
          found_pos <= {pick_pidx, 1'b1};
          found_payload <= pick_payload[1];
        end else if (even_near) begin
          found_pos <= {pick_pidx, 1'b0};
          found_payload <= pick_payload[0];
        end
      end
    end

`ifndef SYNTHESIS
    logic [NEAR_W-1:0] kept_near;
    logic [SIDX_W-1:0] kept_pos;
    logic [SIDX_W-1:0] kept_step;
    logic              kept_before;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        kept_before <= 1'b0;
      end else begin
        kept_before <= found && armed;
      end
    end

    always_ff @(posedge clk) begin
      kept_pos <= found_pos;
      if (armed && pick_valid) begin
        if (odd_near) begin
          kept_near <= pick_near[1];
        end else if (even_near) begin
          kept_near <= pick_near[0];
        end
      end
    end

    assign kept_step = found_pos - kept_pos;

    a_kept_near :
    assert property (@(posedge clk) disable iff (!rst_n)
        found && armed |-> kept_near >= NEAR_W'(found_value))
    else $error("ck_timing_argmax: kept position is not near the maximum");

    a_kept_advances :
    assert property (@(posedge clk) disable iff (!rst_n)
        found && armed && kept_before |-> !kept_step[SIDX_W-1])
    else $error("ck_timing_argmax: kept position moved back");
`endif
  end else begin : g_earliest
    logic     [SIDX_W-1:0] pick_pos;
    payload_t              pick_payload;

    always_ff @(posedge clk) begin
      pick_pos <= {order_pidx, !pick_even};
      pick_payload <= pick_even ? order_payload[0] : order_payload[1];
    end

    // Only a strictly larger value replaces the best, so ties keep the earliest position
    always_ff @(posedge clk) begin
      if (armed && pick_valid && max_rises) begin
        found_value <= pick_value;
        found_pos <= pick_pos;
        found_payload <= pick_payload;
      end
    end
  end

  // Give the window start until a position is found
  // The live start is used because the registered one still holds the previous search's
  // start in a search's first cycle, and other windows are derived from this position.
  assign best_value = found ? found_value : '0;
  assign best_pos = found ? found_pos : first;
  assign best_payload = found ? found_payload : payload_t'(0);

  // Parameter checks
  if (STREAM_DELAY == 1) begin : g_delay_check
    $error("ck_timing_argmax: STREAM_DELAY must be 0 or at least 2");
  end

  // Assertions
`ifndef SYNTHESIS
  a_window_armed :
  assert property (@(posedge clk) disable iff (!rst_n)
      need_arm && stream_valid
      && ({stream_pidx, 1'b0} - first < count || {stream_pidx, 1'b1} - first < count)
      |-> armed)
  else $error("ck_timing_argmax: window position reached before the search was armed");

  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) done && arm |=> done)
  else $error("ck_timing_argmax: done dropped while armed");

  a_best_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
      found && armed |=> !armed || found_value >= $past(
      found_value
  ))
  else $error("ck_timing_argmax: best value fell");
`endif

endmodule
