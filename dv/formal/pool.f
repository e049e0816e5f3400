+incdir+rtl
+incdir+dv/formal
rtl/smb_ram_1r1w.v
rtl/smb_fifo.v
rtl/smb_ctag_tagq.v
rtl/smb_ctag_pool.v
dv/formal/pool_harness.sv
dv/formal/pool_sva.sv
dv/formal/pool_inv.sv
dv/formal/tb_pool.sv
