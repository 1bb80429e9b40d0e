-f rtl/hsm_lib.f
-f rtl/hsm_macros.f
-f rtl/hsm_lib_chk.f
-f rtl/lane/lane.f
-f rtl/lane/lane_chk.f
dv/unit/order_store/tb_order_store_scan.sv
