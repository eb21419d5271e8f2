-f rtl/convert/irz_convert.f
dv/unit/convert/convert_tb.sv
