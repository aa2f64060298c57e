# Global routing layers

# Keep part of each layer's tracks out of the global router's capacity, as
# syn/config.mk sets per unit. The platform keeps 5%, so global routing packs
# Metal2 and Metal3 and leaves Metal4 and Metal5 nearly empty. The host's
# layout had 48,521 violations after the first detailed routing pass with 5%
# held back, and with half it had 20,682 there and none at the end of detailed
# routing.
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) \
  $::env(EQR_LAYER_ADJUSTMENT)

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
