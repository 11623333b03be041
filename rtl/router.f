rtl/router/tsy_router.sv
