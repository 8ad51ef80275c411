-Wextra
-Werror

// Unique case statements keep a default arm, so synthesis gets a defined
// value for unlisted codes while simulation still flags overlaps.
-Wno-case-redundant-default

// Width casts are written once for both builds. A cast that is a no-op at
// one build's sizes is needed at the other's.
-Wno-useless-cast
