[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DEQR_NUM_TONES=2 -DEQR_MAX_WINDOW=64 -DEQR_NUM_PEERS=1 --top eqr_link_formal eqr_pkg.sv eqr_link.sv eqr_link_formal.sv
prep -top eqr_link_formal

[files]
../rtl/eqr_pkg.sv
../rtl/eqr_link.sv
eqr_link_formal.sv
