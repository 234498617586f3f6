# package: NUM_DATA_BINS=4 OUT_W=1 WEIGHT_W=1

[tasks]
stream_stable
no_valid_after_reset
no_invented_beat
presented_whole
outstanding_bound
drop_when_full
track_whole
track_payload
track_early_end
track_progress
lost_only_at_end
lost_without_commit
lost_when_presented

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --ignore-assertions ck_pkg_formal.sv ck_ram_1r1w.sv ck_out_buffer.sv --top ck_out_buffer
read_slang ck_pkg_formal.sv ck_out_buffer_formal.sv --top ck_out_buffer_formal
prep -top ck_out_buffer_formal
stream_stable: chformal -assert -remove c:* c:stream_stable %d
no_valid_after_reset: chformal -assert -remove c:* c:no_valid_after_reset %d
no_invented_beat: chformal -assert -remove c:* c:no_invented_beat %d
presented_whole: chformal -assert -remove c:* c:presented_whole %d
outstanding_bound: chformal -assert -remove c:* c:outstanding_bound %d
drop_when_full: chformal -assert -remove c:* c:drop_when_full %d
track_whole: chformal -assert -remove c:* c:track_whole %d
track_payload: chformal -assert -remove c:* c:track_payload %d
track_early_end: chformal -assert -remove c:* c:track_early_end %d
track_progress: chformal -assert -remove c:* c:track_progress %d
lost_only_at_end: chformal -assert -remove c:* c:lost_only_at_end %d
lost_without_commit: chformal -assert -remove c:* c:lost_without_commit %d
lost_when_presented: chformal -assert -remove c:* c:lost_when_presented %d

[files]
rtl/ck_ram_1r1w.sv
rtl/ck_out_buffer.sv
dv/formal/out_buffer/ck_out_buffer_formal.sv
dv/formal/out_buffer/ck_out_buffer_track.svh
