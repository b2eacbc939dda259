// slang lint options. A waiver goes here as -Wno-NAME with its reason above it.
-Wextra
-Werror
// Every unique case keeps a default arm so that an unreachable select still
// drives known values in silicon, which -Wextra reports as redundant.
-Wno-case-redundant-default
