# ============================================================================
# port.sby : per-ID send and return order at four bursts
# ============================================================================
[tasks]
return_order
send_order

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
return_order: read_slang -D GK_PROVE_RETURN -I . gk_prio_enc.v gk_port_rd_order.v gk_port_order_formal.sv --top gk_port_order_formal
send_order: read_slang -D GK_PROVE_SEND -I . gk_prio_enc.v gk_port_rd_order.v gk_port_order_formal.sv --top gk_port_order_formal
prep -top gk_port_order_formal
flatten
memory_map
opt -full
setundef -anyseq
opt -full

[files]
../../rtl/include/gk_defs.vh
../../rtl/lib/gk_prio_enc.v
../../rtl/port/gk_port_rd_order.v
gk_port_order_formal.sv
