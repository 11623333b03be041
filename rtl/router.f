rtl/router/tsy_router_lane_sink.sv
rtl/router/tsy_router.sv
