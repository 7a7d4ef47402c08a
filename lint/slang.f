// the package is shared by every unit, the testbench and the C header, so one build reads only part of it
-Wno-unused-package-parameter
-Wno-unused-package-typedef
-Wno-unused-package-subroutine
