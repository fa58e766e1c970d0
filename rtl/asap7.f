rtl/asap7/fakeram7_2048x39.sv
rtl/asap7/fakeram_256x128.sv
