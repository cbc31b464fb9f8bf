# Submodules stay black boxes, and equiv_struct merges each pair of instances whose inputs are
# proved equal, so only the top level of the unpacker is compared.
read_slang --ignore-assertions rtl/agd_pkg.sv rtl/fakeram_stubs.sv rtl/agd_ram_1r1w.sv \
  rtl/agd_unpacker_route.sv rtl/agd_unpacker_asm.sv rtl/agd_unpacker_rxbuf.sv gold.sv gate.sv \
  --top agd_unpacker_gold --top agd_unpacker_gate --blackboxed-module agd_unpacker_route \
  --blackboxed-module agd_unpacker_asm --blackboxed-module agd_unpacker_rxbuf
proc
opt_clean
async2sync
equiv_make agd_unpacker_gold agd_unpacker_gate equiv
equiv_struct
equiv_simple
equiv_induct
equiv_status -assert
