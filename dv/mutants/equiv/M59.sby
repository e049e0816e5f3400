# Metadata unit against its mutated copy from a common zero start and reset, under the
# write unit's contract, and the write unit checked against that contract
[tasks]
miter
contract

[options]
mode prove
miter: depth 2
contract: depth 3

[engines]
miter: smtbmc bitwuzla
contract: smtbmc yices

[script]
miter: read_slang -D FORMAL -C proof.unit -C gold.unit -I gate gate/smb_h2d_meta.v gate/smb_pi_field.v gate/smb_rr_pick.v m59_contract.sv m59_miter.sv --top m59_config
miter: prep -top m59_miter
miter: flatten
miter: memory_map
miter: opt -fast
miter: setundef -zero -init
contract: read_slang -D FORMAL -C free.unit -y rtl -I rtl rtl/smb_h2d.v m59_contract.sv m59_h2d.sv --top m59_h2d_config
contract: prep -top smb_h2d
contract: delete -output
contract: opt_clean
contract: memory_map
contract: opt_clean
contract: setundef -anyseq

[files]
m59_contract.sv
miter: m59_models.sv
miter: m59_miter.sv
miter: gold/smb_defs.vh gold/rtl/smb_defs.vh
miter: gold/smb_h2d_meta.v gold/rtl/smb_h2d_meta.v
miter: gold/smb_pi_field.v gold/rtl/smb_pi_field.v
miter: gold/smb_rr_pick.v gold/rtl/smb_rr_pick.v
miter: gate/smb_defs.vh gate/rtl/smb_defs.vh
miter: gate/smb_h2d_meta.v gate/rtl/smb_h2d_meta.v
miter: gate/smb_pi_field.v gate/rtl/smb_pi_field.v
miter: gate/smb_rr_pick.v gate/rtl/smb_rr_pick.v
contract: m59_free.sv
contract: m59_h2d.sv
contract: rtl gold/rtl

[file proof.unit]
--library proof -I gate m59_models.sv

[file gold.unit]
--library gold gold/smb_h2d_meta.v gold/smb_pi_field.v gold/smb_rr_pick.v

[file free.unit]
--library free -I rtl m59_free.sv
