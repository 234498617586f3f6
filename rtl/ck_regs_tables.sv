// Register sequence and pilot tables

module ck_regs_tables
  import ck_pkg::*;
  import ck_regs_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic            [APB_ADDR_W-1:0] address,
    input  ck_reg_write_t                    register_write,
    input  logic                             locked,
    output logic                             mapped,
    output logic                             refused,
    output logic            [APB_DATA_W-1:0] read_data,
    output ck_short_coef_t                   short_coef,
    output ck_long_coef_t                    long_coef,
    output ck_long_qpsk_t                    long_qpsk,
    output ck_pilot_table_t                  pilot_table,
    output ck_pilot_mask_t                   pilot_mask,
    output logic                             pilots_ok
);

  // Tables
  ck_short_coef_t short_q;
  ck_long_coef_t long_q;
  ck_long_qpsk_t qpsk_q;
  ck_pilot_table_t pilot_q;
  ck_pilot_mask_t pilot_mask_q;
  logic pilots_ok_q;

  // Decode
  logic is_short;
  logic is_long;
  logic is_qpsk;
  logic is_pilot;
  logic [APB_ADDR_W-3:0] word;
  logic [2:0] short_index;
  logic [5:0] long_index;
  logic [4:0] qpsk_index;
  logic [PILOT_IDX_W-1:0] pilot_index;
  logic [APB_DATA_W-1:0] write_data;
  logic [APB_DATA_W/8-1:0] write_strobe;

  // Check a used bin index
  function automatic logic used_bin(input logic [BIN_IDX_W-1:0] bin);
    return (bin >= BIN_IDX_W'(1) && bin <= BIN_IDX_W'(USED_HALF)) ||
        (bin >= BIN_IDX_W'(FFT_N - USED_HALF));
  endfunction

  // Pack a pilot entry for read back
  function automatic logic [APB_DATA_W-1:0] pilot_word(input ck_pilot_entry_t entry);
    return {14'd0, entry.qpsk, 7'd0, entry.bin};
  endfunction

  assign write_data = register_write.data;
  assign write_strobe = register_write.strobe;

  // Locate the table word
  assign word = address[APB_ADDR_W-1:2];
  assign short_index = 3'(word - ADDR_SHORT_BASE[APB_ADDR_W-1:2]);
  assign long_index = 6'(word - ADDR_LONG_BASE[APB_ADDR_W-1:2]);
  assign qpsk_index = 5'(word - ADDR_QPSK_BASE[APB_ADDR_W-1:2]);
  assign pilot_index = PILOT_IDX_W'(word - ADDR_PILOT_BASE[APB_ADDR_W-1:2]);

  // Decode the address
  assign is_short = address >= ADDR_SHORT_BASE && address < ADDR_SHORT_END;
  assign is_long = address >= ADDR_LONG_BASE && address < ADDR_LONG_END;
  assign is_qpsk = address >= ADDR_QPSK_BASE && address < ADDR_QPSK_END;
  assign is_pilot = address >= ADDR_PILOT_BASE && address < ADDR_PILOT_END;
  assign mapped = is_short || is_long || is_qpsk || is_pilot;
  assign refused = mapped && locked;

  // Write the tables while unlocked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_q <= '0;
      long_q  <= '0;
      qpsk_q  <= '0;
      pilot_q <= '0;
    end else if (register_write.valid) begin
      if (is_short) begin
        short_q[short_index*CODES_PER_WORD+:CODES_PER_WORD] <=
            merge(short_q[short_index*CODES_PER_WORD+:CODES_PER_WORD], write_data, write_strobe);
      end
      if (is_long) begin
        long_q[long_index*CODES_PER_WORD+:CODES_PER_WORD] <=
            merge(long_q[long_index*CODES_PER_WORD+:CODES_PER_WORD], write_data, write_strobe);
      end
      if (is_qpsk) begin
        qpsk_q[qpsk_index*QPSK_PER_WORD+:QPSK_PER_WORD] <=
            merge(qpsk_q[qpsk_index*QPSK_PER_WORD+:QPSK_PER_WORD], write_data, write_strobe);
      end
      if (is_pilot) begin
        logic [APB_DATA_W-1:0] value;
        value = merge(pilot_word(pilot_q[pilot_index]), write_data, write_strobe);
        pilot_q[pilot_index].bin  <= value[BIN_IDX_W-1:0];
        pilot_q[pilot_index].qpsk <= value[17:16];
      end
    end
  end

  // Check the pilot table and build its mask
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilots_ok_q  <= 1'b0;
      pilot_mask_q <= '0;
    end else begin
      logic ok;
      ck_pilot_mask_t mask;
      ok   = 1'b1;
      mask = '0;
      for (int entry = 0; entry < NUM_PILOTS; entry++) begin
        ok = ok && used_bin(pilot_q[entry].bin);
        for (int other = entry + 1; other < NUM_PILOTS; other++) begin
          ok = ok && pilot_q[entry].bin != pilot_q[other].bin;
        end
        mask[pilot_q[entry].bin] = 1'b1;
      end
      pilots_ok_q  <= ok;
      pilot_mask_q <= mask;
    end
  end

  // Select read data
  always_comb begin
    read_data = '0;
    if (is_short) begin
      read_data = short_q[short_index*CODES_PER_WORD+:CODES_PER_WORD];
    end else if (is_long) begin
      read_data = long_q[long_index*CODES_PER_WORD+:CODES_PER_WORD];
    end else if (is_qpsk) begin
      read_data = qpsk_q[qpsk_index*QPSK_PER_WORD+:QPSK_PER_WORD];
    end else if (is_pilot) begin
      read_data = pilot_word(pilot_q[pilot_index]);
    end
  end

  assign short_coef  = short_q;
  assign long_coef   = long_q;
  assign long_qpsk   = qpsk_q;
  assign pilot_table = pilot_q;
  assign pilot_mask  = pilot_mask_q;
  assign pilots_ok   = pilots_ok_q;

  // Assertions
  table_unchanged_while_locked :
  assert property (@(posedge clk) disable iff (!rst_n) locked && $past(
      locked
  ) |-> $stable(
      pilot_q
  ) && $stable(
      long_q
  ) && $stable(
      short_q
  ) && $stable(
      qpsk_q
  ));
  no_table_write_while_locked :
  assert property (@(posedge clk) disable iff (!rst_n) register_write.valid && mapped |-> !locked);

endmodule
