"""Top-level testbench environment for pxt_top"""
