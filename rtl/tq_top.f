rtl/pkg/tq_pkg.sv
-f rtl/if/if.f
-f rtl/lib/lib.f
-f rtl/csr/csr.f
-f rtl/tap/tap.f
-f rtl/faw/faw.f
-f rtl/gate/gate.f
-f rtl/ref/ref.f
-f rtl/budget/budget.f
-f rtl/rh/rh.f
-f rtl/cas/cas.f
-f rtl/loop/loop.f
-f rtl/pool/pool.f
-f rtl/telem/telem.f
-f rtl/energy/energy.f
-f rtl/thermal/thermal.f
-f rtl/stats/stats.f
rtl/top/tq_decide.sv
rtl/top/tq_top.sv
