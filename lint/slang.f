// the package is shared by every unit, the testbench and the C header, so one build reads only part of it
-Wno-unused-package-parameter
-Wno-unused-package-typedef
-Wno-unused-package-subroutine

// sized casts keep the sign of an integer literal, and loop indexes are int against int unsigned
// bounds, so these fire on every such line; Verilator's WIDTH rules check the widths themselves
-Wno-arith-op-mismatch
-Wno-bitwise-op-mismatch
-Wno-sign-compare
-Wno-sign-conversion

// widths are cast at assignments to struct fields and ports even where they already match
-Wno-useless-cast

// a unique case keeps its default so that synthesis gets a defined value for unknown selects
-Wno-case-redundant-default
-Wno-case-enum-explicit

// unused_* variables take the bits that are left unread on purpose; Verilator reports every other
// variable that is set and never read
-Wno-unused-but-set-variable
