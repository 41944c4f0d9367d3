"""Etamine-QCS transaction model."""
