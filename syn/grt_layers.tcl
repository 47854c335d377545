# Global routing capacity per layer, sourced before global routing
#
# The platform derates every layer by 5%, and global routing then keeps
# nearly all wiring on Metal2 and Metal3, where the detailed router is left
# with thousands of shorts next to the cell pins. Halving those two layers
# moves the longer wires up to Metal4 and Metal5.
set_global_routing_layer_adjustment Metal2 0.5
set_global_routing_layer_adjustment Metal3 0.5
set_global_routing_layer_adjustment Metal4-Metal5 0.05
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
