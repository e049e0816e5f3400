+incdir+rtl
+incdir+dv/formal
rtl/smb_h2d_stream.v
dv/formal/stage_harness.sv
dv/formal/stage_sva.sv
dv/formal/stage_inv.sv
dv/formal/tb_stage.sv
