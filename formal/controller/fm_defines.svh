// Proof build switches

// The wrappers read before this file keep their simulation checks out of the proof. The
// controller files read after it bring their proof properties in.
`undef SYNTHESIS
