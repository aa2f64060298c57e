# Induction step of the result queue helpers, with the other groups held before.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -G CHECK_GROUP=5 -DEQR_NUM_TONES=2 -DEQR_MAX_WINDOW=64 -DEQR_NUM_PEERS=1 --top eqr_stream_builder_formal eqr_pkg.sv eqr_stream_queue.sv eqr_stream_builder.sv eqr_stream_builder_formal.sv
prep -top eqr_stream_builder_formal

[files]
../rtl/eqr_pkg.sv
../rtl/eqr_stream_queue.sv
../rtl/eqr_stream_builder.sv
eqr_stream_builder_formal.sv
