# Connect the harness ports to the registers of the reference framer
connect -set reference_active g_miter.u_reference.rec_active_q
connect -set reference_start g_miter.u_reference.rec_start_q
connect -set reference_count g_miter.u_reference.rec_count_q
connect -set reference_left g_miter.u_reference.rec_left_q
connect -set reference_slip g_miter.u_reference.rec_slip_q
connect -set reference_pend g_miter.u_reference.rec_pend_q
connect -set reference_pend_late g_miter.u_reference.rec_pend_late_q
connect -set reference_pend_win g_miter.u_reference.rec_pend_win_q
connect -set reference_head g_miter.u_reference.head_q
connect -set reference_gap g_miter.u_reference.gap_q
connect -set reference_reading g_miter.u_reference.reading_q
connect -set reference_read_count g_miter.u_reference.read_count_q
connect -set reference_read_pidx g_miter.u_reference.read_pidx_q
connect -set reference_read_odd g_miter.u_reference.read_odd_q
connect -set reference_next_tag g_miter.u_reference.next_tag_q
connect -set reference_over g_miter.u_reference.over_q
