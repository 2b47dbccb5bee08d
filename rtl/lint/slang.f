-Wextra
// A width cast in parameterized code is needed by Verilator in the instances where the widths
// differ, and does nothing in the others.
-Wno-useless-cast
// Every case carries a default, also under unique, so that synthesis builds no latch and the
// netlist matches the RTL when no item matches.
-Wno-case-redundant-default
-Werror
