// =============================================================================
// slang_waivers.f : slang warning waivers with reasons
// =============================================================================

// Every waiver is one -Wno- option, and the comment above it gives the reason.
