rtl/asd_pkg.sv
rtl/asd_ram_1r1w.sv
rtl/asd_re_bank.sv
rtl/asd_re_records.sv
rtl/asd_re_ingest.sv
rtl/chk/asd_re_ingest_chk.sv
rtl/chk/asd_re_records_chk.sv
dv/bind/asd_re_ingest_bind.sv
dv/bind/asd_re_records_bind.sv
