-f rtl/common.f
-f rtl/router.f
dv/unit/router/tb_router.sv
