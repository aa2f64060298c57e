rtl/sva/eqr_acq_front_sva.sv
rtl/sva/eqr_demod_sva.sv
rtl/sva/eqr_discriminator_sva.sv
rtl/sva/eqr_host_sva.sv
rtl/sva/eqr_integrator_sva.sv
rtl/sva/eqr_link_sva.sv
rtl/sva/eqr_seq_trig_queue_sva.sv
rtl/sva/eqr_sequencer_sva.sv
rtl/sva/eqr_stream_sva.sv
rtl/sva/eqr_stream_prefetch_sva.sv
rtl/sva/eqr_ram_2p_sva.sv
