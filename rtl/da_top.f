-f rtl/common/common.f
-f rtl/ctrl/ctrl.f
-f rtl/align/align.f
-f rtl/fe/fe.f
-f rtl/merge/merge.f
-f rtl/window/window.f
-f rtl/tnr/tnr.f
-f rtl/ref/ref.f
-f rtl/sdn/sdn.f
-f rtl/demosaic/demosaic.f
-f rtl/ccm/ccm.f
-f rtl/tone/tone.f
-f rtl/stats/stats.f
-f rtl/out/out.f
rtl/top/da_top.sv
