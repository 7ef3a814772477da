rtl/tsh_pkg.sv
-f rtl/common.f
-f rtl/regs/regs.f
-f rtl/ctx/ctx.f
-f rtl/mem/mem.f
-f rtl/wqe/wqe.f
-f rtl/inflight/inflight.f
-f rtl/sched/sched.f
-f rtl/tx/tx.f
-f rtl/rx/rx.f
-f rtl/resp/resp.f
-f rtl/place/place.f
-f rtl/cmpl/cmpl.f
-f rtl/ack/ack.f
-f rtl/retx/retx.f
-f rtl/path/path.f
rtl/tsh_rdma.sv
