rtl/lib/asap7/fakeram7_64x256.sv
