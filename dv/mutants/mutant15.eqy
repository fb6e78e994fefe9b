# gold/ and gate/ are copies of the tree made by dv/mutants/prove.py, gate/ with the fault applied

# The submodules and the key store RAM are black boxes, because the fault is in wdw_keys.sv alone.
[gold]
read_slang --keep-hierarchy -D SYNTHESIS --top wdw_keys gold/rtl/wdw_primes_pkg.sv gold/rtl/wdw_pkg.sv gold/rtl/wdw_keys_pkg.sv gold/rtl/mem/wdw_ram_sp.sv gold/rtl/wdw_keys_cmd.sv gold/rtl/wdw_keys_seq.sv gold/rtl/wdw_keys_krd.sv gold/rtl/wdw_keys.sv
hierarchy -top wdw_keys
blackbox wdw_keys_cmd* wdw_keys_seq* wdw_keys_krd* wdw_ram_sp*
prep -top wdw_keys

[gate]
read_slang --keep-hierarchy -D SYNTHESIS --top wdw_keys gate/rtl/wdw_primes_pkg.sv gate/rtl/wdw_pkg.sv gate/rtl/wdw_keys_pkg.sv gate/rtl/mem/wdw_ram_sp.sv gate/rtl/wdw_keys_cmd.sv gate/rtl/wdw_keys_seq.sv gate/rtl/wdw_keys_krd.sv gate/rtl/wdw_keys.sv
hierarchy -top wdw_keys
blackbox wdw_keys_cmd* wdw_keys_seq* wdw_keys_krd* wdw_ram_sp*
prep -top wdw_keys

# Only ports, registers, the check results and the nets at the black boxes are matched, because
# matching every named net splits the granule loops into thousands of partitions. chk_system is
# left unmatched, since the fault changes its value after the block. It is read only inside the
# key-setup branch, after that branch has assigned it.
[match wdw_keys]
nodefault
gold-nomatch chk_system
gold-match chk_*
gold-match i_*
gold-match o_*
gold-match *_r
gold-match u_*
gold-match cmd_*
gold-match krd_*
gold-match seq_*
gold-match sys_*
gold-match ram_*

[match wdw_keys_*]
gold-match *

[match wdw_ram_sp*]
gold-match *

# each matched vector is one partition rather than one per bit
# owner_r is not grouped, so that each granule's owner tag is its own partition, because the
# whole vector as one partition was still undecided after 20 minutes
[collect wdw_keys]
group chk_answer
group chk_claim
group chk_cls
group chk_count
group chk_handle
group chk_handle_ok
group chk_mark
group chk_mark_state
group chk_range
group chk_tenant
group chk_type
group chk_unmark
group cls_r
group cmd_base
group cmd_free
group cmd_gran
group cmd_ram_addr
group cmd_ram_grant
group cmd_ram_req
group cmd_ram_wdata
group cmd_ram_we
group count_r
group first_r
group krd_ram_addr
group krd_ram_grant
group krd_ram_req
group lock_r
group o_bits
group o_bits_valid
group o_key_chk
group o_key_chk_valid
group o_key_cmd_done_status
group o_key_cmd_done_valid
group o_key_cmd_ready
group o_key_done_slot
group o_key_done_valid
group o_key_req_ready
group o_krd_data
group o_krd_valid
group o_pair_busy
group o_pair_slot
group o_rd_ready
group o_rd_req
group o_rd_req_valid
group o_scrubbing
group o_sys_error
group o_sys_ready
group o_sys_req_cls
group o_sys_req_handle
group o_sys_req_valid
group o_xfer
group o_xfer_valid
group ram_addr
group ram_en
group ram_rdata
group ram_wdata
group ram_we
group seq_ram_addr
group seq_ram_grant
group seq_ram_req
group seq_ram_wdata
group seq_ram_we
group state_r
group sys_done_count_r
group sys_error_r
group sys_init
group sys_req_index_r
group type_r
group used_r
group uses_r
group valid_r

[strategy sat]
use sat
depth 2
