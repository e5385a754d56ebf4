# Every event uses one whole table: three inputs with 4-entry banks (see the
# harness). prove is unbounded (abc pdr), so it holds in every reachable
# state, not only to a depth. cover is a bounded search of 16 cycles that
# shows a swap landing between an event's read and its entry is reachable.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top abq_tdc_table_formal abq_pkg.sv abq_ram_1r1w.sv abq_tdc_table_init.sv abq_tdc_table_window.sv abq_tdc_build_ctl.sv abq_tdc_table.sv abq_tdc_table_formal.sv
prep -top abq_tdc_table_formal

[files]
../rtl/pkg/abq_pkg.sv
../rtl/lib/abq_ram_1r1w.sv
../rtl/tdc/abq_tdc_table_init.sv
../rtl/tdc/abq_tdc_table_window.sv
../rtl/tdc/abq_tdc_build_ctl.sv
../rtl/tdc/abq_tdc_table.sv
abq_tdc_table_formal.sv
