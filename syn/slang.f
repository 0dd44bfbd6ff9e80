// slang lint options: every warning is enabled and fatal, except those below
-Weverything
-Werror
// Parameters are int unsigned while signals are logic vectors, and Verilator's
// WIDTH and SIGN checks already cover these mixes with exact widths
-Wno-sign-compare
-Wno-sign-conversion
-Wno-arith-op-mismatch
-Wno-bitwise-op-mismatch
// Every case over an enum carries a default arm
-Wno-case-enum-explicit
// The package serves every build and unit, so each build leaves parts unused
-Wno-unused-package-parameter
-Wno-unused-package-typedef
// Width casts that are identities in one build are needed in another
-Wno-useless-cast
