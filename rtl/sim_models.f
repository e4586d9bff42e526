// simulation models of the ASAP7 fakeram macros, never synthesized
rtl/macros/fakeram7_256x32.sv
