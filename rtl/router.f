rtl/router/tsy_router_inj_queue.sv
rtl/router/tsy_router_lane_sink.sv
rtl/router/tsy_router.sv
