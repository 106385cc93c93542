rtl/asd_pkg.sv
rtl/asd_ram_1p.sv
rtl/asd_chan_store.sv
rtl/chk/asd_chan_store_chk.sv
dv/bind/asd_chan_store_bind.sv
