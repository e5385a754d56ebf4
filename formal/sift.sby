# Sifting unit: group stage, packer and output queue at full size, with the
# input stage's register free every cycle but for the end of a run, which
# comes alone, with an empty cycle after it and at least four cycles after
# the one before, as the record path sends it.
# order: no event is lost or duplicated in grouping (groups opened less groups
# closed is the open group) or in packing (events handed on less those in
# pushed words is the open word), events leave in words in the order of
# their groups, and every closed group reaches the decoy tap exactly once,
# the cycle after it closes. Kept records carry fresh 16-bit identities in
# their slot field, so the result covers the first 65,533 kept records
# after reset.
# k-induction of depth 8, with lemmas that place the open word, the tokens
# and the open group between the last event out and the next identity.
# queue: the output queue never holds more than four words after a cycle's
# pushes and pops, unbounded by PDR.
[tasks]
order
queue

[options]
order: mode prove
order: depth 8
queue: mode prove

[engines]
order: smtbmc --syn bitwuzla
queue: abc pdr

[script]
order: read_slang -G PROVE_QUEUE=0 -G PROVE_ORDER=1 --top abq_sift_formal abq_pkg.sv abq_sift_pkg.sv abq_sift_group.sv abq_sift_pack.sv abq_sift_queue.sv abq_sift_formal.sv
queue: read_slang -G PROVE_QUEUE=1 -G PROVE_ORDER=0 --top abq_sift_formal abq_pkg.sv abq_sift_pkg.sv abq_sift_group.sv abq_sift_pack.sv abq_sift_queue.sv abq_sift_formal.sv
prep -top abq_sift_formal

[files]
../rtl/pkg/abq_pkg.sv
../rtl/sift/abq_sift_pkg.sv
../rtl/sift/abq_sift_group.sv
../rtl/sift/abq_sift_pack.sv
../rtl/sift/abq_sift_queue.sv
abq_sift_formal.sv
