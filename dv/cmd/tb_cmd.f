// Command and error unit testbench
-F ../../rtl/common/common.f
-F ../../rtl/cmd/cmd.f
-F ../../rtl/err/err.f
-F ../../rtl/cmd/cmd_chk.f
-F ../../rtl/err/err_chk.f
tb_cmd.sv
