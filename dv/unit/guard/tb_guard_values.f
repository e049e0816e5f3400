+incdir+rtl
+incdir+dv/tb
dv/unit/guard/tb_guard_values.sv
