# Buffer manager cell-list proofs at 8 cells
#
# prove: unbounded with abc pdr. It covers the properties that abc pdr closes within the time
#   limit: LinkCollisionForwarded, OfferDuringInit and the unit's own handshake, slot and write
#   queue assertions.
# bmc: every property, bounded to a depth of 17 steps from reset. Reset takes step 0 and the init
#   sweep the next 8, so the proof reaches 8 cycles of traffic. CellCount, NoDoubleAlloc,
#   OfferedCellHeld, OfferWhenEmpty, OfferWhenAllHeld, SpliceHeadNext, ListHeadFree,
#   ListReadCurrent, LinkReadData, SpliceChainLegal and FreeCellsInRange are proved to this depth
#   only. They rest on the shape of the linked free list, which abc pdr did not close, and each
#   further step roughly triples the run time.
# cover: reaches three splices at once, a pop forwarded from the write queue, a splice behind a
#   full prefetch FIFO and the hand-out of that chain's head (step 22), and every cell held.

[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 17
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --single-unit -D GK_RAM_FLOP_MAX_BITS=1048576 -D GK_NUM_CELLS=8 gk_bufmgr_assert.svh gk_pkg.sv gk_ram_pkg.sv gk_ram_1rw.sv gk_ram_1r1w.sv gk_bufmgr_pkg.sv gk_bufmgr_linkq.sv gk_bufmgr.sv gk_bufmgr_props.sv gk_bufmgr_formal.sv --top gk_bufmgr_formal
prep -top gk_bufmgr_formal
prove: chformal -remove gk_bufmgr_formal/u_props.CellCount gk_bufmgr_formal/u_props.NoDoubleAlloc gk_bufmgr_formal/u_props.OfferedCellHeld gk_bufmgr_formal/u_props.OfferWhenEmpty gk_bufmgr_formal/u_props.OfferWhenAllHeld gk_bufmgr_formal/u_props.SpliceHeadNext
prove: chformal -remove gk_bufmgr_formal/ListReadCurrent gk_bufmgr_formal/ListHeadFree gk_bufmgr_formal/u_props.LinkReadData gk_bufmgr_formal/u_props.gen_chain_check[*].SpliceChainLegal gk_bufmgr_formal/u_dut.FreeCellsInRange

[files]
gk_bufmgr_assert.svh
../../rtl/common/gk_assert.svh
../../rtl/common/gk_pkg.sv
../../rtl/common/gk_ram_pkg.sv
../../rtl/common/gk_ram_1rw.sv
../../rtl/common/gk_ram_1r1w.sv
../../rtl/bufmgr/gk_bufmgr_pkg.sv
../../rtl/bufmgr/gk_bufmgr_linkq.sv
../../rtl/bufmgr/gk_bufmgr.sv
gk_bufmgr_props.sv
gk_bufmgr_formal.sv
