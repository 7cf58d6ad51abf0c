rtl/common/bnt_pkg.sv
rtl/common/bnt_ptp_pkg.sv
rtl/common/bnt_sync_bit.sv
rtl/common/bnt_sync_pulse.sv
rtl/common/bnt_cdc_fifo.sv
rtl/tx/bnt_tx_edit.sv
rtl/tx/bnt_tx_patch.sv
rtl/tx/bnt_tx_path.sv
rtl/tx/bnt_tx_gmii.sv
rtl/tx/bnt_tx_mac.sv
