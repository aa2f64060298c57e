[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DEQR_NUM_TONES=2 -DEQR_MAX_WINDOW=64 -DEQR_NUM_PEERS=1 --top eqr_seq_results_formal eqr_pkg.sv eqr_seq_results.sv eqr_seq_results_formal.sv
prep -top eqr_seq_results_formal

[files]
../rtl/eqr_pkg.sv
../rtl/eqr_seq_results.sv
eqr_seq_results_formal.sv
