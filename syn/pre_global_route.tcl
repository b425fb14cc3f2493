set_global_routing_layer_adjustment M2 $::env(KD_M2_ADJUSTMENT)
