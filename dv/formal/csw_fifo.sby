# Every word leaves once, unchanged and in order, and the count is right
# depth3: 3 words of 4 bits, unbounded (PDR)
# depth4: 4 words of 4 bits, unbounded (PDR)
# reset2: 2 words of 4 bits with the top 2 reset, unbounded (PDR)
[tasks]
depth3
depth4
reset2

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_assert.svh rtl/csw_fifo.sv csw_fifo_props.sv csw_fifo_formal.sv --top csw_fifo_formal -G DEPTH=3
depth4: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_assert.svh rtl/csw_fifo.sv csw_fifo_props.sv csw_fifo_formal.sv --top csw_fifo_formal -G DEPTH=4
reset2: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_assert.svh rtl/csw_fifo.sv csw_fifo_props.sv csw_fifo_formal.sv --top csw_fifo_formal -G DEPTH=2 -G RESET_W=2
prep -top csw_fifo_formal

[files]
rtl/csw_assert.svh rtl/pkg/csw_assert.svh
rtl/csw_fifo.sv rtl/prim/csw_fifo.sv
csw_fifo_props.sv dv/formal/csw_fifo_props.sv
csw_fifo_formal.sv dv/formal/csw_fifo_formal.sv
