"""Troilite-LL transaction-level reference model."""
