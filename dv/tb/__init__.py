"""Reusable pyuvm agents for the block's ports."""
