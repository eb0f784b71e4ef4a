"""Bit-accurate word-level model of the Deschutes-DSP receive chain.

Import the modules directly (``from dsc_model.chain import DscModel``), so that
the channel generator and the register model load without the chain.
"""
