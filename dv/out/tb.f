// Output unit testbench
-F ../../rtl/common/common.f
-F ../common/chk.f
-F ../../rtl/out/out.f
-F chk.f
tb_out.sv
