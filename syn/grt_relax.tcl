# Global routing keeps 15 % of each layer's tracks in reserve instead of the
# platform's 25 %, for a unit whose overflow sits in a few hot spots.
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.15
