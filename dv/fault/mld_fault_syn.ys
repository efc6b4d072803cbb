# Gate-level netlist of one narrow PE

read_verilog -Irtl/include rtl/pea/mld_pea_fma.v rtl/pea/mld_pea_pe.v rtl/pea/mld_pe_narrow.v
synth -flatten -top mld_pe_narrow

# Turn enable flops into plain flops and multiplexers
dffunmap

abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX
opt_clean -purge
stat
