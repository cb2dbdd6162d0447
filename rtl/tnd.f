-f rtl/common/common.f
-f rtl/control/control.f
-f rtl/ingress/ingress.f
-f rtl/notch/notch.f
-f rtl/detector/detector.f
-f rtl/buffer/buffer.f
-f rtl/timing/timing.f
-f rtl/carrier/carrier.f
-f rtl/demapper/demapper.f
-f rtl/assembly/assembly.f
-f rtl/decoder/decoder.f
-f rtl/egress/egress.f
-f rtl/top/top.f
