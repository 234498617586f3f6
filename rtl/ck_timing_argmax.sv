// Fine timing windowed argmax

module ck_timing_argmax
  import ck_pkg::*;
#(
    parameter int unsigned VALUE_W      = 31,
    parameter type         payload_t    = logic,
    parameter int unsigned STREAM_DELAY = 0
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
  logic     [ SIDX_W-1:0]              pick_pos;
  payload_t                            pick_payload;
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

  // Pick the pair's candidate
  // The even position wins a tie because it is earlier.
  always_ff @(posedge clk) begin
    if (order_inside[0] && (!order_inside[1] || order_even_first)) begin
      pick_value <= order_value[0];
      pick_pos <= {order_pidx, 1'b0};
      pick_payload <= order_payload[0];
    end else begin
      pick_value <= order_value[1];
      pick_pos <= {order_pidx, 1'b1};
      pick_payload <= order_payload[1];
    end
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

  // Keep the best candidate
  // Only a strictly larger value replaces the best, so ties keep the earliest position.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found <= 1'b0;
      done  <= 1'b0;
    end else if (!armed) begin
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

  always_ff @(posedge clk) begin
    if (armed && pick_valid && (!found || pick_value > found_value)) begin
      found_value <= pick_value;
      found_pos <= pick_pos;
      found_payload <= pick_payload;
    end
  end

  assign best_value = found ? found_value : '0;
  assign best_pos = found ? found_pos : first_q;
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
