# Sequential equivalence of the window queue against its form before the fanout rework. The prove
# task is an unbounded 1-induction on the outputs and the helper ties. The bmc task checks the same
# assertions from reset and gives a trace when the proof fails. The cover task shows that full,
# flushed and refilled queues are reached. make window-equiv writes the old form to build/ first.

[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
prove: read_slang -DEQR_NUM_TONES=2 -DEQR_MAX_WINDOW=64 -DEQR_NUM_PEERS=1 --top eqr_acq_window_equiv eqr_pkg.sv eqr_acq_window_old.sv eqr_acq_window.sv eqr_acq_window_equiv.sv
bmc: read_slang -DEQR_NUM_TONES=2 -DEQR_MAX_WINDOW=64 -DEQR_NUM_PEERS=1 --top eqr_acq_window_equiv eqr_pkg.sv eqr_acq_window_old.sv eqr_acq_window.sv eqr_acq_window_equiv.sv
cover: read_slang -G CHECK_HELPERS=0 -DEQR_NUM_TONES=2 -DEQR_MAX_WINDOW=64 -DEQR_NUM_PEERS=1 --top eqr_acq_window_equiv eqr_pkg.sv eqr_acq_window_old.sv eqr_acq_window.sv eqr_acq_window_equiv.sv
prep -top eqr_acq_window_equiv

[files]
../rtl/eqr_pkg.sv
../build/formal/window_equiv_src/eqr_acq_window_old.sv
../rtl/eqr_acq_window.sv
eqr_acq_window_equiv.sv
