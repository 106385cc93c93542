rtl/asd_pkg.sv
rtl/asd_ram_1r1w.sv
rtl/asd_chan_fetch_asm.sv
rtl/asd_chan_fetch.sv
rtl/chk/asd_chan_fetch_chk.sv
dv/bind/asd_chan_fetch_bind.sv
