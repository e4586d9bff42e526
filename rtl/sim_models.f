// simulation models of the ASAP7 fakeram macros, never synthesized
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_64x21.sv
