[tasks]
image control
search control
gradient control
image_data image data
search_data search data
gradient_data gradient data

[options]
control: mode prove
data: mode bmc
data: depth 8

[engines]
control: abc pdr
data: abc bmc3

[script]
image: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 -G KIND=0 -G PIX_W=12 -G PORTS=4 --top dof_formal_line_store \
search: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 -G KIND=1 -G PIX_W=12 -G PORTS=2 --top dof_formal_line_store \
gradient: read_slang -D SYNTHESIS -D DOF_MAX_WIDTH=64 -D DOF_MAX_LEVELS=2 -G KIND=2 -G PIX_W=26 -G PORTS=2 --top dof_formal_line_store \
  dof_pkg.sv \
  dof_ram.sv \
  fakeram_512x8.sv \
  fakeram7_256x32.sv \
  fakeram7_128x64.sv \
  fakeram_256x64.sv \
  fakeram_256x128.sv \
  fakeram7_256x256.sv \
  fakeram7_2048x39.sv \
  dof_line_store.sv \
  dof_formal_line_store_check.sv \
  dof_formal_line_store.sv
prep -top dof_formal_line_store
flatten
control: chformal -remove c:*p_window_data c:*p_word_data
opt -full
memory_map
opt -full
splitcells
splitnets
opt_clean
opt -full
data: techmap
data: opt -fast
setundef -anyseq

[files]
../../rtl/dof_pkg.sv
../../rtl/common/dof_ram.sv
../../rtl/macros/fakeram_512x8.sv
../../rtl/macros/fakeram7_256x32.sv
../../rtl/macros/fakeram7_128x64.sv
../../rtl/macros/fakeram_256x64.sv
../../rtl/macros/fakeram_256x128.sv
../../rtl/macros/fakeram7_256x256.sv
../../rtl/macros/fakeram7_2048x39.sv
../../rtl/common/dof_line_store.sv
dof_formal_line_store_check.sv
dof_formal_line_store.sv
