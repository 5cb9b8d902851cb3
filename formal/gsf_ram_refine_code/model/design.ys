# running in gsf_ram_refine_code/src/
read_slang -DFORMAL -DSYNTHESIS -I. --top gsf_secded_fv gsf_secded_enc.v gsf_secded_dec.v gsf_secded_fv.sv
prep -top gsf_secded_fv

hierarchy -smtcheck
rename -witness
write_jny -no-connections ../model/design.json
write_rtlil ../model/design.il
