// =============================================================================
// waivers.slang : slang lint waivers, one reason each
// =============================================================================

// RAM models load random contents in an initial block, as a powered-up macro holds
--allow-dup-initial-drivers

// Casts to a named width stay where that width equals the operand's today, so a parameter change cannot slip through
-Wno-useless-cast
