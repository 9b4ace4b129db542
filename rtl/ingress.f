rtl/ingress/ane_ingress_power.sv
rtl/ingress/ane_ingress.sv
