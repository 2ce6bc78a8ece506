// Behavioral model of the ASAP7 macro fakeram7_2048x39, under the macro's name and pins.
`include "cmb_fakeram_macro.svh"
`CMB_FAKERAM_MACRO(fakeram7_2048x39, 2048, 39)
