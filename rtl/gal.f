gal_pkg.sv
-F common/common.f
-F host/host.f
-F dma/dma.f
-F srch/srch.f
-F rrec/rrec.f
-F cons/cons.f
-F tree/tree.f
-F node/node.f
-F sort/sort.f
-F crc/crc.f
-F enc/enc.f
top/gal_engine.sv
top/gal_top.sv
