// Lint options and waivers for slang, each waiver with its reason
-Wextra
-Wunused

// The package serves both variants, the testbench and the register header, so each variant
// leaves some of its constants and types unused.
-Wno-unused-package-parameter
-Wno-unused-package-typedef

// The Gray conversions in the package serve the two FIFO sides only.
-Wno-unused-package-subroutine

// Verilator's UNUSEDSIGNAL reports unused ports and signals too, with waivers scoped to one
// signal in verilator.vlt, which slang's options cannot scope. These two are left to it.
-Wno-unused-port
-Wno-unused-but-set-variable
