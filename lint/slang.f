// Lint waivers

// Unique case with a default item is the house idiom: unique tells synthesis the
// items never overlap, and the default still drives known values for the codes
// that no item names.
-Wno-case-redundant-default
