# M21: the reset value of an empty wait queue's tail. The miter holds the
# queues and their mutated copy under the ordering route's contract. prove is
# an unbounded proof (PDR) at the shipped size, since the queues have no
# parameters. Run by prove.sh M21.
[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -I pkg pkg/csw_pkg.sv gold_queue.sv gate_queue.sv M21_miter.sv --top csw_order_queue_miter
prep -top csw_order_queue_miter
opt -fast

[files]
pkg/csw_pkg.sv gold/rtl/pkg/csw_pkg.sv
pkg/csw_assert.svh gold/rtl/pkg/csw_assert.svh
gold_queue.sv gold/rtl/core/csw_order_queue.sv
gate_queue.sv gate/rtl/core/csw_order_queue.sv
M21_miter.sv M21_miter.sv
