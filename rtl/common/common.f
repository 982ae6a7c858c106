rtl/common/smn_fifo.sv
rtl/common/smn_rr_arb.sv
rtl/common/smn_lowest_one.sv
rtl/common/smn_onehot_mux.sv
rtl/common/smn_secded_enc.sv
rtl/common/smn_secded_dec.sv
rtl/common/smn_ram_sp.sv
rtl/common/smn_ram_1r1w.sv
