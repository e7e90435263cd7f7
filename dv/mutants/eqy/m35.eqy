# Row 35: the sentinel below the leading-one vector of the a-b order
[gold]
read_slang -DSYNTHESIS --top rl_l2_atom {gold}/rtl/rl_pkg.sv {gold}/rtl/l2/rl_l2_atom_int.sv {gold}/rtl/l2/rl_l2_atom_fadd.sv {gold}/rtl/l2/rl_l2_atom.sv
prep -top rl_l2_atom

[gate]
read_slang -DSYNTHESIS --top rl_l2_atom {gate}/rtl/rl_pkg.sv {gate}/rtl/l2/rl_l2_atom_int.sv {gate}/rtl/l2/rl_l2_atom_fadd.sv {gate}/rtl/l2/rl_l2_atom.sv
prep -top rl_l2_atom

# The count differs only when the two near operands are equal, where the sum
# is the exact zero. Showing that needs the adders whole, so none of their
# inner nets is matched.
[match *]
gold-nomatch u_fadd*

[strategy sat]
use sat
depth 2
