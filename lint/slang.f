// Default and extra warnings, each of them an error

-Wextra
-Werror

// Width casts in parameterized modules are needed in some configurations and are
// no-ops in others, so a cast to the same type is no fault.
-Wno-useless-cast

// A default under unique case gives defined outputs for encodings that never
// occur, and keeps synthesis from inferring latches there.
-Wno-case-redundant-default
