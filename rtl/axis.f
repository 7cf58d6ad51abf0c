rtl/common/bnt_pkg.sv
rtl/common/bnt_fifo.sv
rtl/rx/bnt_axis_rx.sv
rtl/tx/bnt_axis_tx.sv
