# Global routing layers for Clarity-TSU

# Keep part of Metal2 and Metal3 free for pin access, because with the
# platform's 5% the global router put almost every wire on those two layers
# and detailed routing was left with thousands of Metal2 spacing and short
# violations that it did not resolve
set_global_routing_layer_adjustment Metal2 0.50
set_global_routing_layer_adjustment Metal3 0.30
set_global_routing_layer_adjustment Metal4-Metal5 0.10

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
