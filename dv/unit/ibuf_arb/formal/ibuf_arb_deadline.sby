# Transmitter read deadline of the ingress buffer arbiter: unbounded proof
# with 4 and 6 links, and a bounded run with 6. Run from this folder.
[tasks]
prove6 links6
prove4 links4
bmc6 links6

[options]
prove6: mode prove
prove4: mode prove
bmc6: mode bmc
bmc6: depth 12

[engines]
prove6: abc pdr
prove4: abc pdr
bmc6: abc bmc3

[script]
links6: read_slang -I. gsf_ram_1p.v gsf_ibuf_arb.v gsf_ibuf_arb_fv.sv --top gsf_ibuf_arb_fv -G LINKS=6
links4: read_slang -I. gsf_ram_1p.v gsf_ibuf_arb.v gsf_ibuf_arb_fv.sv --top gsf_ibuf_arb_fv -G LINKS=4
prep -top gsf_ibuf_arb_fv

[files]
../../../../rtl/include/gsf_defs.vh
gsf_ram_1p.v stub/gsf_ram_1p.v
../../../../rtl/ingress/gsf_ibuf_arb.v
gsf_ibuf_arb_fv.sv
