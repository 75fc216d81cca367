# Global routing layers and capacity, read once at floorplan
#
# The global router leaves DHN_ROUTING_ADJUSTMENT of every routing layer's
# tracks to the detailed router. ASAP7's own setting is 0.25; a unit whose
# detailed routing does not converge takes a larger share (syn/syn.mk).
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) \
  $::env(DHN_ROUTING_ADJUSTMENT)
set_routing_layers -clock $::env(MIN_CLK_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
