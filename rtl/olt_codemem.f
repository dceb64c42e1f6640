-f rtl/common.f
rtl/codemem/olt_code_arbiter.sv
rtl/codemem/olt_codemem.sv
