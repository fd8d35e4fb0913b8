# Equivalence of mutant M12 with the unit it was drawn from
[gold]
read_slang {root}/rtl/common/omp_pkg.sv {root}/rtl/regs/omp_regs_counters.sv {root}/rtl/regs/omp_regs_gcl.sv {root}/rtl/regs/omp_regs_rx.sv {root}/rtl/regs/omp_regs.sv --top omp_regs -DSYNTHESIS
prep -top omp_regs
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 2 -w

[gate]
read_slang {root}/rtl/common/omp_pkg.sv {root}/rtl/regs/omp_regs_counters.sv {root}/rtl/regs/omp_regs_gcl.sv {root}/rtl/regs/omp_regs_rx.sv {mutant}/rtl/regs/omp_regs.sv  --top omp_regs -DSYNTHESIS
prep -top omp_regs
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 2 -w

# The changed register and the page number it qualifies are not compare
# points, so the proof runs through both to the unit's outputs
[match omp_regs]
gold-nomatch dec_page_valid_q
gold-nomatch dec_page_q
gate-nomatch dec_page_valid_q
gate-nomatch dec_page_q

# The partitions that hold the changed register skip induction, so their
# proof is the PDR one from the reset state
[strategy sat]
use sat
depth 2
noapply omp_regs.selected_hit
noapply omp_regs.selected_rdata
noapply omp_regs.u_gcl_page.write_i
noapply omp_regs.u_rx_pages.write_i.0
noapply omp_regs.u_rx_pages.write_i.1
noapply omp_regs.write_page.0
noapply omp_regs.write_page.1
noapply omp_regs.write_page.2
noapply omp_regs.write_page.3

# From the reset state, so states that reset never reaches do not count
[strategy sby]
use sby
depth 6
engine abc pdr
