-f rtl/common/common.f
-f rtl/macros/macros_sim.f
-f rtl/notch/notch.f
dv/model/notch.c
dv/units/notch_bank/tb_notch_bank.sv
