rtl/common/gft_pkg.sv
rtl/mem/gft_fifo.sv
rtl/parse/gft_parser.sv
dv/unit/parser/tb_parser.sv
