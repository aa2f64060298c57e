# Unbounded proof by k-induction of the record order at the builder output. Each stream_records
# proof checks one group of the harness and assumes the other groups one cycle earlier, so together
# they are one induction of length 2 over all groups.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -G CHECK_GROUP=1 -DEQR_NUM_TONES=2 -DEQR_MAX_WINDOW=64 -DEQR_NUM_PEERS=1 --top eqr_stream_builder_formal eqr_pkg.sv eqr_stream_queue.sv eqr_stream_builder.sv eqr_stream_builder_formal.sv
prep -top eqr_stream_builder_formal

[files]
../rtl/eqr_pkg.sv
../rtl/eqr_stream_queue.sv
../rtl/eqr_stream_builder.sv
eqr_stream_builder_formal.sv
