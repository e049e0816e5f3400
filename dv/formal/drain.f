+incdir+rtl
+incdir+dv/formal
rtl/smb_fifo.v
rtl/smb_rr_pick.v
rtl/smb_h2d_drain.v
dv/formal/drain_harness.sv
dv/formal/drain_sva.sv
dv/formal/drain_inv.sv
dv/formal/tb_drain.sv
