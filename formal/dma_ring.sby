# Ring proof: no W beat writes a ring entry outside [RING_WR, RING_RD - 1) while the host
# frees only reported entries. Every W beat also belongs to an AW and ends its burst where
# AWLEN says, and no burst leaves its block.
#
# The harness takes the DMA's admission, AXI engine and report units (abq_dma_admit,
# abq_dma_axi, abq_dma_report) with 32-byte blocks (4 words, 2 beats), 4-bit ring positions,
# a 4-beat buffer, two bursts outstanding (four burst credits) and rings of one to three
# blocks. The AXI subordinate, with any response, and the records, RUN, IRQ_COUNT,
# IRQ_TIMEOUT, WB_EN and the error clear are free.
#
# property, admission, bursts and bus are k-induction of depth 1 (smtbmc with bitwuzla), so
# the result is unbounded. The harness writes the invariant out in four groups: the property;
# admission's position, room pipeline and open burst; every burst placed in ring order from
# the completed position to the admission position, with RING_WR, the queue pointers, credits
# and error sequence; and the AWs and W beats in flight against the issued bursts. Each task
# asserts one group and assumes all four in the cycle before, so the four tasks together are
# one induction step and all four must pass. With the cover beside them on two cores they took
# 11, 10, 53 and 20 s.
#
# Left out: abq_dma's own logic, which takes a new ring, restarts the units and keeps IDLE.
# The ring is fixed from reset, so a ring change is not covered. Records carry no data, the
# clock that stamps bursts stands at 0, the packer and the buffer banks are left out, and the
# W engine's bank conflicts are free. WB_ADDR lies outside the ring.
#
# cover is a bounded search of 20 cycles (43 s) that reaches a full ring at step 6, a write
# to the last free entry at step 13 and a rewind past RING_WR after a bus error at step 18. A
# wrap of the written position is past its reach: a search for one found none within 26
# cycles, which took 12 minutes.
[tasks]
property
admission
bursts
bus
cover

[options]
property: mode prove
property: depth 1
admission: mode prove
admission: depth 1
bursts: mode prove
bursts: depth 1
bus: mode prove
bus: depth 1
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
property: read_slang -G PROVE=1 --top abq_dma_formal abq_pkg.sv abq_axi_wr_if.sv abq_dma_pkg.sv abq_dma_admit.sv abq_dma_axi.sv abq_dma_report.sv abq_dma_formal.sv
admission: read_slang -G PROVE=2 --top abq_dma_formal abq_pkg.sv abq_axi_wr_if.sv abq_dma_pkg.sv abq_dma_admit.sv abq_dma_axi.sv abq_dma_report.sv abq_dma_formal.sv
bursts: read_slang -G PROVE=4 --top abq_dma_formal abq_pkg.sv abq_axi_wr_if.sv abq_dma_pkg.sv abq_dma_admit.sv abq_dma_axi.sv abq_dma_report.sv abq_dma_formal.sv
bus: read_slang -G PROVE=8 --top abq_dma_formal abq_pkg.sv abq_axi_wr_if.sv abq_dma_pkg.sv abq_dma_admit.sv abq_dma_axi.sv abq_dma_report.sv abq_dma_formal.sv
cover: read_slang -G COVER=1 --top abq_dma_formal abq_pkg.sv abq_axi_wr_if.sv abq_dma_pkg.sv abq_dma_admit.sv abq_dma_axi.sv abq_dma_report.sv abq_dma_formal.sv
prep -top abq_dma_formal
memory_map
opt -fast -purge

[files]
../rtl/pkg/abq_pkg.sv
../rtl/if/abq_axi_wr_if.sv
../rtl/dma/abq_dma_pkg.sv
../rtl/dma/abq_dma_admit.sv
../rtl/dma/abq_dma_axi.sv
../rtl/dma/abq_dma_report.sv
abq_dma_formal.sv
