// Register status, counters and results

module ck_regs_report
  import ck_pkg::*;
  import ck_regs_pkg::*;
#(
    parameter ck_cfg_t CFG = CK_CFG_BUILD
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic          [APB_ADDR_W-1:0] address,
    input  ck_reg_write_t                  register_write,
    input  ck_status_t                     status,
    input  logic                           enable,
    input  logic                           cfg_error,
    output logic                           mapped,
    output logic                           read_only,
    output logic          [APB_DATA_W-1:0] read_data,
    output logic                           irq
);

  localparam logic [MAX_ANT-1:0] BUILT_ANTENNAS = MAX_ANT'((1 << CFG.num_ant) - 1);
  localparam logic [APB_DATA_W-1:0] ID_VALUE = {16'h434B, 8'h01, 8'(CFG.num_ant)};

  // Sticky status and interrupt
  ck_reg_status_t status_q;
  ck_reg_status_t status_event;
  logic [STATUS_W-1:0] status_clear;
  logic [STATUS_W-1:0] irq_enable_q;

  // Counters
  logic [NUM_COUNTERS-1:0][CNT_W-1:0] counter_q;
  logic [NUM_COUNTERS-1:0] counter_event;
  logic [NUM_COUNTERS-1:0] counter_clear;
  logic [COUNTER_SLOTS-1:0][CNT_W-1:0] counter_read;
  logic [COUNTER_INDEX_W-1:0] counter_index;
  logic is_counter;

  // Results
  ck_reg_results_t results_q;

  // Write decode
  logic [APB_DATA_W-1:0] write_data;
  logic [APB_DATA_W/8-1:0] write_strobe;

  assign write_data = register_write.data;
  assign write_strobe = register_write.strobe;

  // Decode the address
  assign counter_index = COUNTER_INDEX_W'(address[APB_ADDR_W-1:2] - ADDR_CNT_BASE[APB_ADDR_W-1:2]);
  assign is_counter = address >= ADDR_CNT_BASE && address < ADDR_CNT_END &&
      !(address >= ADDR_CNT_GAP && address < ADDR_CNT_SAT);

  always_comb begin
    unique case (address)
      ADDR_ID, ADDR_STATE, ADDR_IRQ_PENDING, ADDR_RES_COARSE, ADDR_RES_RESIDUAL, ADDR_RES_THETA1,
      ADDR_RES_THETA2, ADDR_RES_ESTIMATE, ADDR_RES_EXP, ADDR_RES_SLIPS, ADDR_RES_FAIL,
      ADDR_RES_SMOOTH: begin
        mapped = 1'b1;
        read_only = 1'b1;
      end
      ADDR_STATUS, ADDR_IRQ_EN, ADDR_CNT_CLEAR: begin
        mapped = 1'b1;
        read_only = 1'b0;
      end
      default: begin
        mapped = is_counter;
        read_only = is_counter;
      end
    endcase
  end

  // Collect sticky status
  always_comb begin
    status_event = '0;
    status_event.cfg_error = cfg_error;
    status_event.sync_fail = status.sync_fail;
    status_event.drop = status.drop;
    status_event.fft_ovf = status.fft_ovf;
    status_event.valid_mismatch = status.valid_mismatch;
    status_event.early_end_lost = status.early_end_lost;
    status_event.pkt_done = status.pkt_done;
    status_event.false_trig = status.false_trig;
    status_event.detect = status.detect;
    status_event.align_overrun = status.align_overrun;
    status_clear = '0;
    if (register_write.valid && address == ADDR_STATUS) begin
      status_clear = STATUS_W'(merge('0, write_data, write_strobe));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      status_q <= (status_q & ~status_clear) | status_event;
    end
  end

  // Hold the interrupt enables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (register_write.valid && address == ADDR_IRQ_EN) begin
      irq_enable_q <= STATUS_W'(merge(APB_DATA_W'(irq_enable_q), write_data, write_strobe));
    end
  end

  // Count events, saturating
  always_comb begin
    counter_event = '0;
    counter_event[CNT_DETECT] = status.detect;
    counter_event[CNT_FALSE_TRIG] = status.false_trig;
    counter_event[CNT_SYNC_FAIL] = status.sync_fail;
    counter_event[CNT_PACKET] = status.pkt_done;
    counter_event[CNT_DROP] = status.drop;
    counter_event[CNT_MISMATCH] = status.valid_mismatch;
    counter_event[CNT_ALIGN_OVERRUN] = status.align_overrun;
    for (int antenna = 0; antenna < MAX_ANT; antenna++) begin
      counter_event[CNT_SAT_BASE+antenna] = status.saturated[antenna] && BUILT_ANTENNAS[antenna];
    end
    counter_clear = '0;
    if (register_write.valid && address == ADDR_CNT_CLEAR) begin
      counter_clear = NUM_COUNTERS'(merge('0, write_data, write_strobe));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else begin
      for (int index = 0; index < NUM_COUNTERS; index++) begin
        if (counter_clear[index]) begin
          counter_q[index] <= CNT_W'(counter_event[index]);
        end else if (counter_event[index] && counter_q[index] != '1) begin
          counter_q[index] <= counter_q[index] + 1'b1;
        end
      end
    end
  end

  // Latch per-packet results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      results_q <= '0;
    end else begin
      if (status.coarse_valid) begin
        results_q.coarse <= status.coarse_angle;
      end
      if (status.residual_valid) begin
        results_q.residual <= status.residual_delta;
      end
      if (status.decision_valid) begin
        results_q.theta1 <= status.theta1;
        results_q.theta2 <= status.theta2;
        results_q.estimate <= status.estimate;
        results_q.fail_code <= status.fail_code;
        results_q.slips_early <= '0;
        results_q.slips_late <= '0;
      end else begin
        if (status.slip_early && results_q.slips_early != '1) begin
          results_q.slips_early <= results_q.slips_early + 1'b1;
        end
        if (status.slip_late && results_q.slips_late != '1) begin
          results_q.slips_late <= results_q.slips_late + 1'b1;
        end
      end
      if (status.exp_valid) begin
        results_q.block_exp <= status.block_exp;
      end
      if (status.smooth_valid) begin
        results_q.smooth_set <= status.smooth_set;
      end
    end
  end

  // Pad the counters to a power of two
  always_comb begin
    counter_read = '0;
    counter_read[NUM_COUNTERS-1:0] = counter_q;
  end

  // Select read data
  always_comb begin
    read_data = '0;
    unique case (address)
      ADDR_ID: read_data = ID_VALUE;
      ADDR_STATE: read_data = APB_DATA_W'({status.seq_state, enable});
      ADDR_STATUS: read_data = APB_DATA_W'(status_q);
      ADDR_IRQ_EN: read_data = APB_DATA_W'(irq_enable_q);
      ADDR_IRQ_PENDING: read_data = APB_DATA_W'(status_q & irq_enable_q);
      ADDR_RES_COARSE: read_data = APB_DATA_W'($unsigned(results_q.coarse));
      ADDR_RES_RESIDUAL: read_data = results_q.residual;
      ADDR_RES_THETA1: read_data = APB_DATA_W'(results_q.theta1);
      ADDR_RES_THETA2: read_data = APB_DATA_W'(results_q.theta2);
      ADDR_RES_ESTIMATE: read_data = APB_DATA_W'(results_q.estimate);
      ADDR_RES_EXP: read_data = APB_DATA_W'(results_q.block_exp);
      ADDR_RES_SLIPS: read_data = APB_DATA_W'({results_q.slips_early, results_q.slips_late});
      ADDR_RES_FAIL: read_data = APB_DATA_W'(results_q.fail_code);
      ADDR_RES_SMOOTH: read_data = APB_DATA_W'(results_q.smooth_set);
      default: begin
        if (is_counter) begin
          read_data = counter_read[counter_index];
        end
      end
    endcase
  end

  assign irq = |(status_q & irq_enable_q);

  // Assertions
  for (genvar index = 0; index < STATUS_W; index++) begin : g_status_checks
    status_held_until_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
      status_q[index] && !status_clear[index] |=> status_q[index]);
  end

  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter_checks
    counter_never_wraps :
    assert property (@(posedge clk) disable iff (!rst_n)
      !counter_clear[index] |=> counter_q[index] >= $past(
        counter_q[index]
    ));
  end

endmodule
