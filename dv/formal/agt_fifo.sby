# agt_fifo: tracked entry, occupancy and flags, unbounded by abc pdr.
# Paths are from the repository root, where make formal starts sby.

[tasks]
depth1 prove d1
depth3 prove d3
depth4 prove d4
depth4_cover cover d4

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
d1: read_slang -D FORMAL -D SYNTHESIS -G DEPTH=1 --top agt_fifo_check agt_fifo.sv agt_fifo_check.sv
d3: read_slang -D FORMAL -D SYNTHESIS -G DEPTH=3 --top agt_fifo_check agt_fifo.sv agt_fifo_check.sv
d4: read_slang -D FORMAL -D SYNTHESIS -G DEPTH=4 --top agt_fifo_check agt_fifo.sv agt_fifo_check.sv
prep -top agt_fifo_check
memory_map

[files]
rtl/common/agt_fifo.sv
dv/formal/agt_fifo_check.sv
