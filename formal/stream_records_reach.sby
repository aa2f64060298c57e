# Cover run against a vacuous record order proof. Within 11 steps of reset a shot of both tones
# must reach shot_done, the shot queue must fill after its pointers have wrapped, and each result
# queue must hold more than half its depth.

[options]
mode cover
depth 11

[engines]
smtbmc bitwuzla

[script]
read_slang -DEQR_NUM_TONES=2 -DEQR_MAX_WINDOW=64 -DEQR_NUM_PEERS=1 --top eqr_stream_builder_formal eqr_pkg.sv eqr_stream_queue.sv eqr_stream_builder.sv eqr_stream_builder_formal.sv
prep -top eqr_stream_builder_formal

[files]
../rtl/eqr_pkg.sv
../rtl/eqr_stream_queue.sv
../rtl/eqr_stream_builder.sv
eqr_stream_builder_formal.sv
