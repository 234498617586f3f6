# Connect the harness ports to the framer registers
connect -set state_active u_dut.rec_active_q
connect -set state_start u_dut.rec_start_q
connect -set state_count u_dut.rec_count_q
connect -set state_left u_dut.rec_left_q
connect -set state_slip u_dut.rec_slip_q
connect -set state_pend u_dut.rec_pend_q
connect -set state_pend_late u_dut.rec_pend_late_q
connect -set state_pend_win u_dut.rec_pend_win_q
connect -set state_head u_dut.head_q
connect -set state_gap u_dut.gap_q
connect -set state_reading u_dut.reading_q
connect -set state_read_count u_dut.read_count_q
connect -set state_read_pidx u_dut.read_pidx_q
connect -set state_read_odd u_dut.read_odd_q
connect -set state_next_tag u_dut.next_tag_q
connect -set state_over u_dut.over_q
