TESTS += test-pilot-track

# Pilot tracker: four antennas, one antenna, and four from a random initial state
test-pilot-track:
	$(SIM_RUN) --name pilot_track --top ck_pilot_track_tb -f dv/units/pilot_track/files.f --test-module test_pilot_track --pythonpath dv/units/pilot_track --pythonpath dv/model
	$(SIM_RUN) --name pilot_track_small --top ck_pilot_track_tb -f dv/units/pilot_track/files.f --test-module test_pilot_track --pythonpath dv/units/pilot_track --pythonpath dv/model --define CK_TRACK_TB_NUM_ANT=1 --env CK_TRACK_NUM_ANT=1
	$(SIM_RUN) --name pilot_track_random --top ck_pilot_track_tb -f dv/units/pilot_track/files.f --test-module test_pilot_track --pythonpath dv/units/pilot_track --pythonpath dv/model --random-state 7 --random-state-module ck_pilot_track
