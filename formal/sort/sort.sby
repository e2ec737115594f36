[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DFORMAL -DTCJ_N_ETA=4 -DTCJ_N_PHI=4 +incdir+rtl rtl/tcj_pkg.sv rtl/if/tcj_cfg_if.sv rtl/if/tcj_cand_if.sv rtl/if/tcj_list_if.sv rtl/units/tcj_sort_pkg.sv rtl/units/tcj_sort_net.sv rtl/units/tcj_sort_merge.sv rtl/units/tcj_sort.sv rtl/units/tcj_sort_chk.sv formal/sort/tcj_sort_prop.sv formal/sort/tcj_sort_formal.sv --top tcj_sort_formal
prep -top tcj_sort_formal

[files]
rtl/tcj_pkg.sv ../../rtl/tcj_pkg.sv
rtl/if/tcj_cfg_if.sv ../../rtl/if/tcj_cfg_if.sv
rtl/if/tcj_cand_if.sv ../../rtl/if/tcj_cand_if.sv
rtl/if/tcj_list_if.sv ../../rtl/if/tcj_list_if.sv
rtl/units/tcj_sort_pkg.sv ../../rtl/units/tcj_sort_pkg.sv
rtl/units/tcj_sort_net.sv ../../rtl/units/tcj_sort_net.sv
rtl/units/tcj_sort_merge.sv ../../rtl/units/tcj_sort_merge.sv
rtl/units/tcj_sort.sv ../../rtl/units/tcj_sort.sv
rtl/units/tcj_sort_chk.sv ../../rtl/units/tcj_sort_chk.sv
formal/sort/tcj_sort_prop.sv tcj_sort_prop.sv
formal/sort/tcj_sort_formal.sv tcj_sort_formal.sv
