# The platform takes 5% off the capacity of every routing layer. With that,
# global routing left Metal4 and Metal5 nearly empty on ysl_lane (1-2% of
# their tracks) and put every net on Metal2 and Metal3, where the cells' pins
# are reached, and the detailed router then found over 14,000 shorts and
# spacing faults there after its first pass. The lower layers are reserved
# more, so that global routing moves the longer nets up.
set_global_routing_layer_adjustment Metal2 0.5
set_global_routing_layer_adjustment Metal3 0.4
set_global_routing_layer_adjustment Metal4-Metal5 0.2

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
