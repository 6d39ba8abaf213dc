macros/fakeram7_2048x39.sv
macros/fakeram_256x128.sv
