# The pick's wires fill the band's horizontal tracks evenly, and at the usual reserve of a
# quarter of every layer the global route overflows on most edges of the band, though every
# edge still has free tracks. The reserve for the detailed router is 10 % here.
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.10
set_routing_layers -clock $::env(MIN_CLK_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
