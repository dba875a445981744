// Every RTL source of the design, each unit through its own list. The
// package comes first, in the common list.
-F common/common.f
-F regs/regs.f
-F cmd/cmd.f
-F disp/disp.f
-F err/err.f
-F lane/lane.f
-F cache/cache.f
-F mem/mem.f
-F out/out.f
-F top/top.f
