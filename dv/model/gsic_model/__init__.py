"""Grenaa-SIC reference model."""
