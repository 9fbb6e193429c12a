// Slang lint settings

// Fail on every warning that slang reports by default
-Werror
