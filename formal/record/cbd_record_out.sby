# Record unit with finishes on four contexts.
# bmc: record order, whole records, release and owed records, bounded to 24 cycles.
# cover: reachability, depth 28.
[tasks]
bmc
cover

[options]
timeout 3600
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 28

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS cbd_pkg.sv cbd_clock_gate.sv cbd_ram_row.sv cbd_sram_2p.sv cbd_sram_1p.sv cbd_record_out.sv cbd_record_out_formal.sv --top cbd_record_out_formal
prep -top cbd_record_out_formal

[files]
formal/cbd_formal_reset.svh
rtl/cbd_pkg.sv
formal/cbd_clock_gate.sv
rtl/cbd_ram_row.sv
rtl/cbd_sram_2p.sv
formal/record/cbd_sram_1p.sv
rtl/cbd_record_out.sv
formal/record/cbd_record_out_formal.sv
