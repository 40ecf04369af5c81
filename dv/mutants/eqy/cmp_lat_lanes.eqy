# gold/ holds the tree's rtl and gate/ the mutated copy
[gold]
read_slang gold/gly_pkg.sv gold/gly_cmp_lat.sv --top gly_cmp_lat -G LANES=8
prep -top gly_cmp_lat
memory_map

[gate]
read_slang gate/gly_pkg.sv gate/gly_cmp_lat.sv --top gly_cmp_lat -G LANES=8
prep -top gly_cmp_lat
memory_map

# the sat strategy closes most partitions inside one yosys process, and pdr
# takes the ones that it leaves open
[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
