// simulation models of the ASAP7 fakeram macros, never synthesized
