// Lint options and waivers of the channelizer for slang, each waiver with its reason
-Wextra
-Wunused

// The packages serve every unit, the testbench and the register header, so the top leaves some
// of their constants, types and functions unused. The RAM wrapper's package is Elbeuf-TIADC's.
-Wno-unused-package-parameter
-Wno-unused-package-typedef
-Wno-unused-package-subroutine

// Verilator's UNUSEDSIGNAL reports unused ports and signals too, with waivers scoped to one
// signal in verilator.vlt, which slang's options cannot scope. These two are left to it.
-Wno-unused-port
-Wno-unused-but-set-variable
