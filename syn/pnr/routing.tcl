# Global routing layers

# Keep half of Metal2 and a third of Metal3 out of the global router's count.
# Every cell pin is reached by a Via1 pad on Metal2, so the router that saw
# 95% of every layer free put nearly all wires on Metal2 and Metal3, left
# Metal4 and Metal5 empty, and the detailed router could not fit Metal2.
set_global_routing_layer_adjustment Metal2 0.5
set_global_routing_layer_adjustment Metal3 0.3
set_global_routing_layer_adjustment Metal4-Metal5 0.1
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
