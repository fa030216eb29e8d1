"""Top-level verification environment"""
