rtl/symbuf/ane_symbuf.sv
