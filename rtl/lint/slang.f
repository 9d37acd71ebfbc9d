// Macro models are simulation stand-ins for the SRAM macros and are never synthesized
--suppress-warnings rtl/lib/sim/*

// Width casts are written for every parameter value, and only some values make them no-ops
-Wno-useless-cast
