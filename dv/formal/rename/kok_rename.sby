[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 7
cover: mode cover
cover: depth 10

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL kok_cfg_pkg.sv kok_pkg.sv kok_uop_if.sv kok_rob_alloc_if.sv kok_issue_in_if.sv kok_commit_if.sv kok_preg_if.sv kok_ctrl_if.sv kok_regfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv kok_ram_1r1w.sv kok_rename.sv kok_rename_formal.sv --top kok_rename_formal
prep -top kok_rename_formal

[files]
dv/formal/kok_cfg_pkg.sv
rtl/pkg/kok_pkg.sv
rtl/if/kok_uop_if.sv
rtl/if/kok_rob_alloc_if.sv
rtl/if/kok_issue_in_if.sv
rtl/if/kok_commit_if.sv
rtl/if/kok_preg_if.sv
rtl/if/kok_ctrl_if.sv
rtl/common/kok_regfile_model.sv
rtl/common/fakeregfile_32x46.sv
rtl/common/fakeregfile_64x64.sv
rtl/common/fakeregfile_128x64.sv
rtl/common/kok_ram_1r1w.sv
rtl/rename/kok_rename.sv
dv/formal/rename/kok_rename_formal.sv
