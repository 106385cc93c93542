rtl/asd_rst_sync.sv
