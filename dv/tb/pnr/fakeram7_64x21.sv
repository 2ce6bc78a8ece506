// Behavioral model of the ASAP7 macro fakeram7_64x21, under the macro's name and pins.
`include "cmb_fakeram_macro.svh"
`CMB_FAKERAM_MACRO(fakeram7_64x21, 64, 21)
