# Layout units and their build sizes

# Every unit that eqr_top instantiates. The reset synchronizer is a two-flop wrapper
# inside eqr_top and is not laid out alone.
UNIT_INSTANCE := s/^[[:space:]]*\(eqr_[a-z0-9_]*\)[[:space:]][[:space:]]*u_[a-z0-9_]*[[:space:]]*(.*/\1/p
EQR_UNITS := $(filter-out eqr_reset_sync,$(shell sed -n '$(UNIT_INSTANCE)' rtl/eqr_top.sv))

# Build size of each unit, the default build unless the unit names its own. The
# datapath units are laid out at one tone, because at eight tones each of them is
# far past what the flow routes in a run.
UNIT_SIZE := NUM_TONES=8 MAX_WINDOW=256 NUM_PEERS=7
UNIT_SIZE_eqr_acq_front := NUM_TONES=1 MAX_WINDOW=256 NUM_PEERS=7
UNIT_SIZE_eqr_demod := NUM_TONES=1 MAX_WINDOW=256 NUM_PEERS=7
UNIT_SIZE_eqr_integrator := NUM_TONES=1 MAX_WINDOW=256 NUM_PEERS=7
UNIT_SIZE_eqr_discriminator := NUM_TONES=1 MAX_WINDOW=256 NUM_PEERS=7

unit_size = $(or $(UNIT_SIZE_$(1)),$(UNIT_SIZE))

# The same size as flow variables and as defines
unit_flow_size = $(addprefix EQR_,$(call unit_size,$(1)))
unit_defines = $(addprefix -DEQR_,$(call unit_size,$(1)))
