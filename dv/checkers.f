dv/checkers/smb_arb_chk.sv
dv/checkers/smb_be_chk.sv
dv/checkers/smb_cq_chk.sv
dv/checkers/smb_ctag_chk.sv
dv/checkers/smb_copy_chk.sv
dv/checkers/smb_d2h_chk.sv
dv/checkers/smb_dptr_chk.sv
dv/checkers/smb_dptr_walk_chk.sv
dv/checkers/smb_err_chk.sv
dv/checkers/smb_fetch_chk.sv
dv/checkers/smb_h2d_chk.sv
dv/checkers/smb_hif_chk.sv
dv/checkers/smb_pi_chk.sv
dv/checkers/smb_qctx_chk.sv
dv/checkers/smb_qctx_doorbell_chk.sv
dv/checkers/smb_regs_chk.sv
dv/checkers/smb_top_chk.sv
dv/checkers/smb_top_dram_chk.sv
