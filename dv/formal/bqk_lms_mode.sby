# The mode hold of the LMS mode switch at 140 lanes, where a hold is 16
# blocks in 16-QAM and 32 in 64-QAM. The block power and the running moments
# are replaced by stubs with the same ports and free outputs
# (bqk_lms_mode_*_stub.sv), so the window flags, the K tests and the MSE are
# free in every cycle, as are the settings, the applies, the valid blocks and
# both resets after the first cycle.
# prove: a change by MSE or K comes after the hold of the last automatic
# change or return to automatic has ended, two such changes lie at least
# 17 valid blocks apart, the hold counter equals its load less the valid
# blocks since and never exceeds it, a held block neither enters DD mode
# nor leaves it by MSE or K, and a change of the 64-QAM stage by K, which
# loads the hold too, comes only after the hold has ended. abc pdr proves it
# for every cycle.
# cover: changes at the end of a 16-QAM and of a 64-QAM hold, a power
# change on the first block of a hold and a return to automatic in a hold.
# Not proved: the statistics themselves, and the unit at 14 lanes.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
timeout 1800

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top bqk_lms_mode_formal bqk_pkg.sv bqk_lms_pkg.sv bqk_lms_mode_power_stub.sv bqk_lms_mode_moments_stub.sv bqk_lms_mode.sv bqk_lms_mode_formal.sv
prep -flatten -top bqk_lms_mode_formal

[files]
rtl/bqk_pkg.sv
rtl/bqk_lms_pkg.sv
dv/formal/bqk_lms_mode_power_stub.sv
dv/formal/bqk_lms_mode_moments_stub.sv
rtl/bqk_lms_mode.sv
dv/formal/bqk_lms_mode_formal.sv
