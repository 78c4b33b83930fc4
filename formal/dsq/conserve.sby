[tasks]
count
cell
frame
beat
cover
reach
leave
leave_cover

[options]
count: mode bmc
count: depth 31
cell: mode bmc
cell: depth 31
frame: mode bmc
frame: depth 26
beat: mode bmc
beat: depth 22
cover: mode cover
cover: depth 23
reach: mode bmc
reach: expect fail
reach: vcd_sim on
reach: depth 31
leave: mode bmc
leave: depth 27
leave_cover: mode cover
leave_cover: depth 27

[engines]
count: abc bmc3
cell: abc scorr; dc2; bmc3
frame: abc scorr; dc2; bmc3
beat: abc bmc3
cover: smtbmc boolector
reach: abc bmc3
leave: abc bmc3
leave_cover: smtbmc boolector

[script]
count: read_slang -D SYNTHESIS -D CHECK_COUNT gep_pkg.sv gep_ram_sp.sv gep_ram_1r1w.sv gep_fifo.sv gep_dsq_pkg.sv gep_dsq_free.sv gep_dsq_ingress.sv gep_dsq_reader.sv gep_dsq_count.sv gep_dsq_queue.sv gep_dsq.sv formal_dsq.sv --top formal_dsq
cell: read_slang -D SYNTHESIS -D CHECK_CELL gep_pkg.sv gep_ram_sp.sv gep_ram_1r1w.sv gep_fifo.sv gep_dsq_pkg.sv gep_dsq_free.sv gep_dsq_ingress.sv gep_dsq_reader.sv gep_dsq_count.sv gep_dsq_queue.sv gep_dsq.sv formal_dsq.sv --top formal_dsq
frame: read_slang -D SYNTHESIS -D CHECK_FRAME gep_pkg.sv gep_ram_sp.sv gep_ram_1r1w.sv gep_fifo.sv gep_dsq_pkg.sv gep_dsq_free.sv gep_dsq_ingress.sv gep_dsq_reader.sv gep_dsq_count.sv gep_dsq_queue.sv gep_dsq.sv formal_dsq.sv --top formal_dsq
beat: read_slang -D SYNTHESIS -D CHECK_BEAT gep_pkg.sv gep_ram_sp.sv gep_ram_1r1w.sv gep_fifo.sv gep_dsq_pkg.sv gep_dsq_free.sv gep_dsq_ingress.sv gep_dsq_reader.sv gep_dsq_count.sv gep_dsq_queue.sv gep_dsq.sv formal_dsq.sv --top formal_dsq
cover: read_slang -D SYNTHESIS gep_pkg.sv gep_ram_sp.sv gep_ram_1r1w.sv gep_fifo.sv gep_dsq_pkg.sv gep_dsq_free.sv gep_dsq_ingress.sv gep_dsq_reader.sv gep_dsq_count.sv gep_dsq_queue.sv gep_dsq.sv formal_dsq.sv --top formal_dsq
reach: read_slang -D SYNTHESIS -D REACH gep_pkg.sv gep_ram_sp.sv gep_ram_1r1w.sv gep_fifo.sv gep_dsq_pkg.sv gep_dsq_free.sv gep_dsq_ingress.sv gep_dsq_reader.sv gep_dsq_count.sv gep_dsq_queue.sv gep_dsq.sv formal_dsq.sv --top formal_dsq
leave: read_slang -D SYNTHESIS -D CHECK_LEAVE gep_pkg.sv gep_ram_sp.sv gep_ram_1r1w.sv gep_fifo.sv gep_dsq_pkg.sv gep_dsq_free.sv gep_dsq_ingress.sv gep_dsq_reader.sv gep_dsq_count.sv gep_dsq_queue.sv gep_dsq.sv formal_dsq.sv --top formal_dsq
leave_cover: read_slang -D SYNTHESIS -D CHECK_LEAVE gep_pkg.sv gep_ram_sp.sv gep_ram_1r1w.sv gep_fifo.sv gep_dsq_pkg.sv gep_dsq_free.sv gep_dsq_ingress.sv gep_dsq_reader.sv gep_dsq_count.sv gep_dsq_queue.sv gep_dsq.sv formal_dsq.sv --top formal_dsq
prep -top formal_dsq

[files]
../../rtl/common/gep_pkg.sv
../../rtl/common/gep_ram_sp.sv
../../rtl/common/gep_ram_1r1w.sv
../../rtl/common/gep_fifo.sv
../../rtl/dsq/gep_dsq_pkg.sv
../../rtl/dsq/gep_dsq_free.sv
../../rtl/dsq/gep_dsq_ingress.sv
../../rtl/dsq/gep_dsq_reader.sv
../../rtl/dsq/gep_dsq_count.sv
../../rtl/dsq/gep_dsq_queue.sv
../../rtl/dsq/gep_dsq.sv
formal_dsq.sv
