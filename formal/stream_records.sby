# Bounded proof. A shot of both tones, armed in the first cycle after reset with its results one
# cycle later, reaches shot_done in step 8, which is the record sequence of one shot at two tones
# (two records, four beats). Depth 11 covers that shot and leaves two steps for a late result, a
# null window or the next shot.

[options]
mode bmc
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
