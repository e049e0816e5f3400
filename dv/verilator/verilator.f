--binary
--timing
--assert
--coverage-line
--coverage-user
--timescale 1ns/1ps
--x-initial unique
dv/verilator/waivers.vlt
